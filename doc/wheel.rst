Calendar wheel
==============

``atr_wheel`` holds one node for every scheduled flow slot and hands the slot
back to the grant lane when its due cycle has come. We keep the nodes in linked
lists in 1R1W RAMs: a fine wheel of ``FineSlots`` slots of 8 cycles, a coarse
wheel of ``CoarseSlots`` slots of half the fine span, and eight per-class ready
lists. A pool of ``2 x Flows`` nodes is shared by all of them.

The slot sizes come from the parameters. With the default build (1,024 and
1,024 slots) a coarse slot is 4,096 cycles, the fine wheel spans 8,192 cycles
and the coarse horizon is 4.19 M cycles. With the formal build (8 and 8 slots,
16 flows) a coarse slot is 32 cycles and the horizon 256 cycles.

Operation
---------

Every list entry carries the node it points to together with that node's
contents (slot, class and due), so a reader never needs a second RAM to
learn what it has just unlinked. Each list has one writer and one reader, and we
split the lists by writer where two writers would meet:

* every fine slot has an insertion list and a cascade list,
* every coarse slot has an insertion list and a re-insertion list,
* every class has a transfer list and an insertion list.

All non-empty bits are flops. Every tail is in a RAM that is read one cycle
ahead of the write. A fine tail has two readers, the append and the transfer
claim, so each fine tail RAM is kept twice, with both copies written alike.

Insertion
~~~~~~~~~

An insertion is accepted in stage I1 and written in stage I2. In I1 the wheel
decides on a refusal from the pool margin, takes a free node and classifies
the due time against ``now_i`` and both wheel pointers as they will stand in
I2:

* a due no more than two cycles ahead of ``now_i``, or in a fine slot the
  transfer has already claimed, goes to the class's insertion ready list;
* a due whose coarse period has already been cascaded goes to fine slot
  ``due[12:3]``;
* any later due goes to coarse slot ``due[21:12]``, clamped to two slots short
  of the coarse horizon, and the node keeps its true due.

``ins_ready_o`` is low until the init sweep has built the free list, for one
cycle in every coarse period while the cascade claims its next slot, and for up
to three cycles after a free while the free list refills its output buffer.
When the pool holds no free node at all, every slot owns a node, so only
reschedules can arrive. They are accepted and refused rather than stalled.

Due transfer
~~~~~~~~~~~~

The transfer pointer claims fine slot ``s`` at ``now_i = 8s + 5``. The claim
reads both head RAMs and latches the tails and non-empty bits. The walk then
moves one node per clock: a live node goes to the transfer ready list of its
class, and a stale node is freed. The first node of a slot is poppable at
``8s + 8``, so no node is released before its due, and a lone node due at the
start of its slot is released 8 cycles late.

To rotate the order of nodes that share a slot, the first node of a slot with
two or more nodes is held back and appended after the others. Flows that keep
landing in one slot together therefore take turns at the front.

A claim may come in the last cycle of the walk before it. A first node that is
still held at that point is carried into the next walk, whose first cycle moves
it out while holding the new slot's first node, even a lone one. A transfer
that is behind therefore moves one node every clock and spends one cycle on an
empty slot. It falls behind only while nodes reach the fine wheel faster than
one per clock on average, and catches up in every cycle without one. The lag is
less than the number of nodes moved since the transfer was last on time, so it
never exceeds ``2 x Flows`` cycles. No node is lost while it lags, because
insertions compare against the pointer rather than against ``now_i``.

The claim register compares ``now_i`` with the pointer as it will stand after a
claim in the same cycle, because a claim can follow the previous one at once
when that slot was empty.

Cascade
~~~~~~~

Coarse slot ``k`` is claimed when the transfer pointer has passed the first
fine slot of period ``k - 1`` (one guard slot), and its two lists are walked
one node per clock. A live node due in period ``k`` goes to the cascade list of
its fine slot, or of the slot after the transfer pointer if the cascade is
late. A live node due later is put back in the coarse wheel, and a stale node
is freed. The fine slot is chosen in stage C1, when the cascade tail is read,
and the node is linked in stage C2. A claim of the fine slot that C2 writes
waits one cycle, as it does for an insertion in I2. A coarse slot of up to about 4,090 nodes is cascaded within its
period. Beyond that the remaining nodes are late by the excess.

The claim takes the read port of the coarse insertion tail RAM, so insertions
are held for that one cycle.

Guard slots
~~~~~~~~~~~

Fine dues in the wheel lie within ``FineSlots - 1`` slots of the transfer
pointer, so the slot being walked is never written. Coarse dues are clamped to
two slots short of the horizon, so the coarse slot being cascaded is never
written either.

Pop
~~~

A pop of class ``c`` takes the head of the class's transfer list or insertion
list, alternating when both hold nodes. Heads are flops. The pop reads the next
entry, which becomes the head in the following cycle, so one class can be
popped every clock. The result appears two cycles after ``pop_valid_i``. In
the cycle between, the node is judged live or stale (see below) and freed.

Live nodes and the pool
-----------------------

A node is live while it is the newest node of its flow slot. Every accepted
insertion, first or reschedule, takes a node from the free list, and that
node becomes the slot's newest. A reschedule therefore leaves the slot's
older nodes stale wherever they wait. Because a new node always comes from
the free list, it is never a node still in the wheel, so an older node can
never become live again. There is no ticket and no limit on the number of
reschedules of one slot beyond the pool rule.

The newest node of every slot is held in three copies of a ``Flows`` x node
RAM, one for each reader: the due transfer, the cascade and the pop. All
three are written alike, one cycle after I2, from install registers of their
own (see "Live node reads" below).

A reschedule is refused, with a ``resched_refused_o`` pulse, only when free
nodes are no more than slots without a node. The rule is kept as one counter,
the margin ``free + valid - Flows``. It starts at ``Flows``, falls by one on
every accepted reschedule and rises by one on every stale node freed, so a
first insertion always finds a free node.

The free list is a FIFO of node numbers in four RAM banks. Frees from the pop,
the transfer and the cascade take consecutive positions, and so distinct banks.
After reset the init sweep writes all node numbers in ``2 x Flows / 4`` cycles
and then raises ``init_done_o``.

Latency
-------

================================================  ===============================
Path                                              Cycles
================================================  ===============================
``pop_valid_i`` to ``pop_valid_o``                2
insertion accepted to poppable (due already)      2
fine slot claim to first node poppable            3
lone node, due to poppable                        0 to 8
init sweep after reset (default build)            2,048 plus 2
================================================  ===============================

RAM ports
---------

Every RAM below is an ``atr_sram_1r1w``. Each port has the one user shown, or
users that never meet. An assertion per list RAM checks this in simulation.
Each port of a live node copy is driven by a single enable, so it needs none.

===================  ===========  =========  ===============================  ===============================
RAM                  Entries      Width      Write                            Read
===================  ===========  =========  ===============================  ===============================
fine head, ins       FineSlots    entry      insertion into an empty slot     transfer claim
fine next, ins       2 x Flows    entry      insertion into a busy slot       transfer walk
fine tail, ins (2)   FineSlots    node       insertion                        insertion (I1), transfer claim
fine head, casc      FineSlots    entry      cascade into an empty slot       transfer claim
fine next, casc      2 x Flows    entry      cascade into a busy slot         transfer walk
fine tail, casc (2)  FineSlots    node       cascade (C2)                     cascade (C1), transfer claim
coarse head, ins     CoarseSlots  entry      insertion into an empty slot     cascade claim
coarse next, ins     2 x Flows    entry      insertion into a busy slot       cascade walk
coarse tail, ins     CoarseSlots  node       insertion                        insertion (I1) or cascade claim
coarse head, reins   CoarseSlots  entry      re-insertion into an empty slot  cascade claim
coarse next, reins   2 x Flows    entry      re-insertion into a busy slot    cascade walk
coarse tail, reins   CoarseSlots  node       re-insertion                     re-insertion or cascade claim
ready next, xfer     2 x Flows    entry      transfer                         pop
ready next, ins      2 x Flows    entry      insertion                        pop
free bank 0 to 3     Flows / 2    node       init sweep or one free           free list prefetch
live, xfer           Flows        node       install entry 1                  transfer walk, a cycle ahead
live, casc           Flows        node       install entry 1                  cascade walk, a cycle ahead
live, pop            Flows        node       install entry 1                  pop, with ``pop_valid_i``
===================  ===========  =========  ===============================  ===============================

An entry is the node number followed by the node's due, class and slot (60
bits in the default build, 44 in the formal build). The two coarse tail
RAMs, the two fine tail RAMs read by the append and the two ready link RAMs
return the new data on a read of the address written in the same cycle. The
copies read by the transfer claim never see that collision, because the claim
waits while its slot is written.

Live node reads
---------------

An accepted insertion passes through three install registers, each holding a
slot and its new node. Entry 0 is loaded in the cycle after acceptance (I2).
Entry 1 holds it in the next cycle and writes it into all three copies.
Entry 2 holds it for one more cycle, after which the copies return it.

A node is judged in cycle ``R + 1`` from a read of its slot's copy issued in
cycle ``R``. The two walks know in ``R`` which node they will emit in
``R + 1``, and the ready lists know in the cycle of ``pop_valid_i`` which node
the pop takes, so every reader addresses its copy in ``R`` and none needs a
stage of its own for the read. A read of the word written in the
same cycle returns the old word, so the read misses exactly the installs held
in the three registers in ``R + 1``. These are the insertions accepted in
``R - 2``, ``R - 1`` and ``R``.

In ``R + 1`` the newest install of the node's slot among the three registers
takes the place of the word read, entry 0 first. The node is live when the
result equals its own number. The pop also counts an insertion of the same
slot accepted in ``R + 1`` itself, and a node popped in that cycle is stale.
This is needed because a reschedule in that cycle has already taken one from
the margin for the node that it makes stale.

So a node is judged against every insertion accepted before the judging
cycle. A node judged live while a
reschedule of its slot is still in flight is judged again by the next reader,
and at the latest by the pop, which reports it stale.

Some cases, with slot 7 holding node 40 in coarse slot 12:

* A reschedule of slot 7 accepted in cycle 100 takes node 41. It is in entry 0
  in 101, written in 102, and in entry 2 in 103. A cascade read for node 40 in
  150 returns 41, so node 40 is stale and is freed in 151. The margin, which
  fell by one in 100, rises again.
* A cascade read in 102 returns 40, because 41 is written in that cycle. In
  103 entry 2 holds slot 7 with node 41, which replaces the word read, and
  node 40 is stale.
* A cascade read in 100 is judged in 101, when entry 0 holds node 41, and
  node 40 is stale.
* A reschedule accepted in 101 is not seen by a judgement in 101. Node 40 goes
  to the fine wheel, and the transfer or the pop frees it as stale later.
* Node 40 heads the ready list of its class and is popped in 200. A
  reschedule of slot 7 accepted in 201 makes it stale in 201, and
  ``pop_live_o`` is low in 202.
* A first insertion of slot 9 accepted in 300, due now, takes node 50. It is
  appended to its ready list in 301 (I2) and written in 302. A pop in 302
  reads slot 9 and gets the old word. In 303 entry 2 holds slot 9 with node
  50, which equals the popped node, and ``pop_live_o`` is high in 304.

Flops
-----

No array indexed by flow slot is kept in flops. The largest flop arrays are
the non-empty bits (two per fine slot and two per coarse slot, 4,096 bits in
the default build) and the ready-list heads and tails.
