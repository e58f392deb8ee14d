Grant lane scheduler
====================

``atr_sched`` turns due flows into grants. Every clock it can take one op into
a six-stage decision pipeline: the head of a class ready list popped from
``atr_wheel``, a flow served from the attention bitmap, or a command. The op
reads the flow's pacing context (PACE) and the published tables, decides
whether the flow gets a grant, goes idle or is blocked, and retires by writing
PACE and GRANTED, pushing the grant and reinserting the flow into the wheel.
Nothing in the pipeline stalls. The lane holds by not issuing, and every op
that issues has room reserved in the queues behind it.

The unit is split into eight modules, and the path unit adds a ninth:

* ``atr_sched`` holds the command register, the op registers of the pipeline,
  the init sweep and the table reads, and wires the others;
* ``atr_sched_issue`` chooses the op of S0, keeps the pop queue and the pop
  turn, and holds class choice (``atr_sched_drr`` inside);
* ``atr_sched_decide`` holds the data of stages S1 to S4 and makes the
  decision;
* ``atr_path_choose`` (path unit only, inside ``atr_sched_decide``) keeps the
  path-choice table, raises the credits, picks the data path and the probe
  path, and writes the row at retire;
* ``atr_sched_retire`` retires the op of S5, keeps the touch and the kept
  reschedules' retry wait, and holds the insertion, grant and completion
  queues;
* ``atr_sched_record`` sends the evict record and takes the install record;
* ``atr_sched_state`` keeps the run state of every slot, the attention bitmap
  and its server (``atr_ffs_rot``);
* ``atr_sched_pace`` keeps PACE in four single-port banks with write buffers;
* ``atr_sched_drr`` picks the class to pop by deficit round robin.

Operation
---------

Issue
~~~~~

Stage S0 takes at most one op per clock, in this order:

#. the held command, when its slot is not in the pipeline;
#. an attention op, when attention has waited 63 cycles with a candidate;
#. the oldest pop result (straight from the wheel when the pop queue is
   empty);
#. an attention op in a cycle that nothing above uses.

An attention op on a scheduled flow is a touch (see "Touch"). It issues only
when no other touch is active, no command or spill op owns a scheduled slot or
waits to, no reschedule is queued and the pop turn is over. A waiting command
thus goes first, and a stream of touches cannot hold it off. In turn, once an
owner op has issued, a touch that the server has found goes before the next
owner op (``attn_turn_q``), which then neither issues nor holds class choice
until the touch has issued. A stream of owner ops cannot hold a touch off
either.

S0 issues the reads of PACE and DOORBELL_COUNT for the op's slot, and S1 those
of PARAM_FLOW and PARAM_PATH. An op issues only when the bank of its slot can take a read, the
lane is not held and the grant and insertion queues have room for every op in
flight plus this one. The lane is held for the cycle after any cycle in which a
grant waited on ``m_gnt_tready_i``.

Decision pipeline
~~~~~~~~~~~~~~~~~

=====  ===================================================================
Stage  Work
=====  ===================================================================
S0     op choice, PACE and DOORBELL_COUNT reads, run state set to in
       pipeline, ``now`` (two cycles back for a wake) and ``time_ns[31:0]``
       sampled
S1     PACE merged with the write buffer, profile index taken, backlog
       ``P - Gf``, ``v - now`` on the integer parts, PARAM_FLOW,
       PARAM_PATH and path-choice reads
S2     profile sampled (quantum, MTU, burst allowance), open paths
       (inflight ``G - C`` below the window plus one packet), backlog
       against the quantum, the floor
       of the start time (``now`` on a wake, ``now - burst_cycles`` on a
       pop), two 16x16 partial products of the multiplier operand and the
       gap, credits raised by the effective weights, pending probes
S3     budget, start time, path choice, probe path, early-node check,
       start time and product (a shift for a whole quantum, the two
       partials otherwise) reduced to two words, low 28 bits of
       ``v + budget x gap``
S4     high 28 bits of ``v + budget x gap``, new G, Gf and credits, the
       final decision, attention bit of the slot cleared
S5     retire: PACE write, GRANTED write, grant and completion pushed,
       wheel insertion, run state written, class charged
=====  ===================================================================

The multiplier operand is the backlog when it is below one quantum and the
last budget on a reschedule. A budget of a whole quantum, or a last budget of
64 KB, multiplies by a shift instead. The gap enters the multiplier straight
from the PARAM_FLOW output, which makes it the first path to check in S2.

S2 forms the open test without a subtract ahead of the compare. With ``M =
2^mtu_log2`` from the flow's profile, it takes the excess ``G - C - W - M``
exactly in 35 bits as ``G + ~C + ~W + ~M + 3``. The four words are reduced to
two in carry-save form, so one carry chain comes ahead of the compare. When C
is ahead of G (the inflight count has wrapped) the path is open only if the
excess is below ``-2^32``. The result equals ``(G - C) mod 2^32 < W + M`` with
the sum taken without wrap, for any 32-bit W.

A decision takes one of these forms:

==================================  ===============================================
Found                               Result
==================================  ===============================================
slot not live                       idle, dropped
pop, or wake with backlog, with     early pop: no data grant, pending probe
``v`` ahead of ``now``              sent, reinserted at the due from the gap
                                    read now (see below)
probe request not yet sent          probe grant, then reinserted at ``now`` if
                                    data or another probe waits, else idle or
                                    blocked as below
backlog 0                           idle
no open path                        blocked
otherwise                           grant, reinserted at ``v >> 24`` of the new v
==================================  ===============================================

An attention op on an idle or blocked flow (a wake) decides the same way, early
case included, except that it starts from ``max(v, now)`` without the burst
allowance and that a wake without backlog is never early. Such a wake goes
idle, or sends a pending probe, and leaves ``v`` as it was. A wake takes as its
``now`` the cycle two cycles before its issue (``PopLatency``, the wheel's pop
latency), which is where a pop issuing in the same cycle left the wheel. The
wake's start and the due of the flow's next pop are then spaced as two pops
are, and the first spacing after a wake stays within the 8 cycles of the
wheel's release. A wake finds ``v`` ahead only after an install that found no
node in its slot, because an idle or blocked flow was last decided by a pop or
wake that was not early.

A ``v`` that reads 2^25 cycles or more ahead of the op's ``now``
(``LeadLimitLog2``) is one left behind by more than 2^31 cycles, because
``budget x gap`` is below 2^24 cycles. S1 flags it (``stale``), and the op
is then not early and starts from its floor, as for a ``v`` behind ``now``.

An early pop takes the multiplier operand and the start time of a reschedule:
``last_budget`` in S2 and ``last_start`` in S3, so S4 holds ``last_start +
last_budget x gap`` with the gap just read. Retire writes it to PACE as the new
``v`` and inserts the flow at its integer part, earlier or later than the
stored due, so that the insertion carries the gap of its own read. Early pops
go through the insertion queue, as reschedules do. Whether a pop or wake is
early is known from ``v - now`` and the backlog in S1 and carried as a flag,
which keeps the compare off the multiplier's operand path in S2.

Path choice
~~~~~~~~~~~

Without the path unit (``PathEn`` 0) a data grant always takes path 0, and the
flow is blocked when path 0 is closed. With it, the path is chosen by smooth
weighted round robin over the open paths, with the credits in the path-choice
table:

* S2 adds the effective weight ``(w + 1) << score`` (1 to 128) from PARAM_FLOW
  to the credit of every path, saturating at 2,047. The add does not wait for
  the open test, which is the long path of S2.
* S3 compares the raised credits of every pair of open paths at once. A path
  wins when it is open and no other open path has a larger credit, or an equal
  one at a lower index, so the choice is one 12-bit compare and an AND deep. The
  sum of the effective weights over the open paths is formed beside it.
* S4 keeps the raise on the open paths, takes the sum off the chosen one
  (saturating at -2,048) and leaves the credits of closed paths unchanged.

The entropy and the empty flag of the chosen path are selected with the one-hot
result, so the choice adds no stage and the round trip stays as it was.

Probe grants
~~~~~~~~~~~~

A path has a pending probe when its PARAM_PATH entry has ``probing`` set and a
``probe_seq`` that differs from the value last sent on it, kept in the
path-choice table. S3 takes the lowest pending path. The probe grant carries
budget 0 and the path's entropy, writes neither PACE nor GRANTED, leaves the
credits alone and records ``probe_seq`` as sent.

A pop or a wake that finds a pending probe sends it instead of the data grant.
The flow then returns to its ready list at ``now_i`` when it has backlog with an
open path or a second pending probe, so the data grant follows one round trip
later. An early pop sends a pending probe and keeps its due. A flow waiting in
the wheel is brought to such a pop by a touch (below), so its
probe leaves one round trip after that. A flow with every path failed is woken
for each request and returns to blocked or idle after it.

Cancel rule
~~~~~~~~~~~

Every op compares the attention sets of both ports against its slot in every
stage from S0 to S4. A decision to go idle or blocked that saw a set in that
window is replaced by an insertion at ``now_i`` into the flow's class ready
list. Because the run state stays "in pipeline" until the end of S5, a set in
S5 finds the bit already cleared and stays pending, and the flow is then served
from the bitmap.

A publisher sets attention in the cycle of its table write, from the run state
it looks up in that cycle. An op that issued earlier reads as in the pipeline
and is reached by the compare above. An op that issues in the write cycle
still reads as scheduled, because the run state changes one cycle after issue,
so it gets no attention and must read the new entry. The published tables are
therefore write-first (the read in the cycle of a write returns the new data).
With read-first tables a pop in the write cycle reads the old window or count
and goes blocked or idle with no wake behind it.

A command op also treats a bit that was set when it issued as a hit, because a
command does not evaluate the flow and would otherwise clear a pending wake.

An op that leaves its flow scheduled clears the flow's bit at retire. The
clear wins over a doorbell set in that cycle, and an event-lane set survives.
The op read DOORBELL_COUNT in S0 and PARAM in S1, so it has not seen the write
that came with the set. The flow has a node in the wheel or in the insertion
queue, and the next op on the slot is the pop of that node. It issues at the
earliest in the cycle after retire, so it reads the new count in S0 and the
new PARAM entries in S1. A doorbell needs no more than that pop. An event-lane
publish can carry a probe request or a gap fall, which must reach a flow that
waits in the wheel, and the attention port does not tell them from other
publishes, so its set survives and the server makes a touch.

A command that found its flow idle or blocked and inserts it at ``now_i``
because of attention clears the bit in the same way, as the pop of that node is
the decision the wake asked for. A command or spill op that found the flow
scheduled evaluated nothing, so it leaves the bit for the attention server.

Late sets
~~~~~~~~~

An event-lane set in S2, S3 or S4 of an op comes after the op's PARAM read and
is cleared by its S4 clear. Each stage register carries a flag
(``late_event``) that records such a set from the port-0 compare of the stage
before. An op that leaves its flow scheduled with the flag set does not clear
the bit at retire but sets it again, so the server makes a touch, as for a set
in S5. The op's own insertion keeps the due it computed, which reflects every
event published up to its PARAM read, as "Latency" in the specification
requires of every insertion. A first version inserted such a flow due at once
instead, and its early pop then kept the earlier of two dues, one of them from
a gap older than the 24-cycle rule allows. ``top_incast`` failed 15 of 9,551
insertion checks with it.

Late writes
~~~~~~~~~~~

An insertion that reaches the wheel at cycle T must carry the gap of every
PARAM_FLOW write of its slot up to T - 4 ("Latency" in the specification). One
that goes to the wheel in its retire cycle read PARAM at T - 4. One that waits
in the insertion queue read it earlier, so the queue watches the PARAM_FLOW
write port (``pf_we_i`` and ``pf_waddr_i`` from the event lane). A write of
cycle c is delayed three cycles and then compared with the slot of the entry
pushed in that cycle and of every queued entry that is not a reschedule. A hit
sets the entry's due to ``now_i``. A write at c lies after the read of an entry
pushed at ``c + 3`` or later, and the hit lands by T - 1 exactly when c is at
most T - 4, so the rule holds for every entry, and a write in the last three
cycles before T, which the rule does not need, is left alone.

The node made due at once pops early, because ``v`` is still the decision's.
The early pop reads PARAM again and reinserts the flow at ``last_start +
last_budget x gap`` with the new gap, which gives the decision's due with the
gap it should have read. Its own insertion goes through the queue and is
watched in the same way. A held head may thus change its due while the wheel's
insertion port is low, which the held-insertion assertion allows only after a
hit on its slot. The compare is a 12-bit match per entry from flops into the
entries' due fields, off the wheel's input path.

With the early pop keeping the earlier of the two dues, as in a first version,
a gap rise met by a waiting insertion would still have reached the wheel with
the old due, so the early pop now takes the new due whichever way it moves.

Touch
~~~~~

An attention op on a scheduled flow is a touch. It reads PACE and the tables
like any op and writes nothing: no PACE, no GRANTED, no path-choice row and no
grant. It computes ``last_start + last_budget x gap`` as an early pop does.
When the flow is live and ``v >> 24`` is more than 8 cycles after the op's
``now`` (``TouchLeadCycles``, judged in S1), and the op finds a probe request
not yet sent or that sum earlier than the stored due, retire queues an
insertion due at ``now_i`` with ``whl_ins_resched_o`` set. The wheel gives the
slot a fresh node and makes the old one stale, and the early pop of the new
node does the work the attention asked for. A flow due within 8 cycles is left
to its own pop, and so is a publish that carried neither (an ACK in the retire
cycle of a decision, for example), which keeps stale nodes, and so refusals,
down. A refused reschedule is kept (see "Kept reschedules").

The touch owns no state the pop could spoil, so it does not stop pops. The pop
of its own node may return while it is in the pipeline. That pop issues beside
the touch (the only case of a slot twice in the pipeline), and the touch then
retires without writing the run state and drops its reschedule. The only
hazard left is the wheel: a node judged live at the wheel's pop stage before
the reschedule is taken, and returned after it, would leave two live nodes for
one slot. A reschedule therefore leaves the insertion queue only while no pop
is outstanding or returning (``pop_quiet``), and class choice is held from S3
of a touch that will move its node until the reschedule has left the queue. A
live pop of the touched slot that returns before that, from the touch's own
issue cycle on, cancels the touch: it retires without its reschedule, or the
reschedule is dropped at the head of the queue. The issue cycle counts because
the run state read at issue does not yet show a pop returning in that cycle.

One touch is active at a time, from its issue until its reschedule has left
the queue or it retires without one. A touch that held class choice (one on a
flow more than 8 cycles ahead) starts a pop turn of 8 cycles (``PopTurnCycles``), counted once its reschedule has left the
queue, and no touch or owner op issues during the turn.

Owner ops
~~~~~~~~~

A command or spill op on a scheduled slot writes PACE while the slot keeps its
wheel node. Pops are stopped while one of them waits to issue, is in the
pipeline or has a reschedule in the insertion queue, and the op issues only
when no pop is in flight and no touch is active. A create or install that
finds its slot scheduled queues a reschedule due at ``now_i``, because the
node left by the previous flow of the slot can be far ahead of the new ``v``.
With that, the node of a live scheduled flow is never due later than ``v >> 24``
unless a reschedule was refused, which is what the touch's 8-cycle test relies
on. After an owner op retires, pops get the same turn of 8 cycles.

Kept reschedules
~~~~~~~~~~~~~~~~

The wheel answers a reschedule in the cycle after it takes it
(``whl_resched_refused_i``). A refusal sets the slot's bit in a kept bitmap in
``atr_sched_state`` and its attention bit, and restarts a retry wait of 256
cycles (``RetryCycles``). The bit clears when the wheel takes a reschedule of
the slot or a live pop of the slot returns. The refusal comes one cycle after
the reschedule left the queue, when no pop was in flight, so it never meets a
pop of the slot.

While any kept bit is set and the wheel refused the last reschedule it
answered (``refused_last_q``), or in the cycle after a reschedule left the
queue (``fired_q``), the head of the insertion queue does not hand a fresh
reschedule to the wheel (``head_defer`` in ``atr_sched_retire``). Each queue
entry carries a retry flag, set by a touch with ``kept``, and only those
entries pass. A deferred entry leaves the queue in the cycle a handover would
have been made and is kept in the next cycle as if the wheel had refused it,
except that the wait does not restart and ``COUNTER[24]`` does not count it.
So a node that the wheel frees at its margin goes to a retry.

``refused_last_q`` clears when the wheel takes a reschedule. A first version
deferred every fresh reschedule while any kept bit was set, which costs each
move a second touch for its retry. Under a steady stream of moves that doubles
the attention server's work per move, and the kept set grew without bound
although the wheel took every retry (``sched_model_refused_load`` on that
version: 14 slots kept and 23 fresh reschedules kept after the first take,
the kept set still not empty 4,014 cycles after the only refusal).

"Any kept bit" is an OR over 4,096 bits. We split it at the flops: 64 group
bits (``kept_group_q``) are registered from the next value of the kept bits,
so their OR equals that of the kept bits in every cycle and the wide OR stays
off the paths that read it.

Retries follow a pointer of their own (``retry_pointer_q``), which moves to
one past the slot of a retry when the retry issues and is moved by nothing
else. A second rotating find-first (``u_retry_scan``, the attention server's
64 x 64 structure) looks for the first kept bit at or after that pointer, and
its result, three cycles old, is the retry target. The attention scan is given
the attention bits with those of kept slots masked (``scan_bits``). Once the
wait is over it is given the target's bit alone, so the retry is the server's
next candidate wherever the server's pointer stands. The retry does not move
the server's pointer. After each retry the scan is given the masked bits again
for one turn (``scan_turn_q``), so that the server's own candidate may issue
first. The turn ends when an attention op that moves the server's pointer
issues, or when a scan result taken at least three cycles into the turn finds
nothing. A drain of K kept slots thus lets one other attention op through per
retry, where a version without the turn let none through for K x 95 cycles.
The first version only unmasked the target's bit, so the scan reached it in
slot order from the server's pointer and could serve every other set bit
first, once per retry (``sched_model_refused_scan`` on that version: no retry
in the 1,812 cycles after the refusal while 126 touches were served). A kept slot
found that is not the target when it reaches S0, because the wait began or a
slot kept ahead of it took over, is passed over (``attn_skip``), which leaves
its bit set and the server's pointer where it was. The target's touch carries
``kept`` and moves the node to ``now_i`` whatever ``v``, holding class choice
from S3 as a touch on a far flow does.

Class choice is held (``class_hold``) only for owner ops and for touches that
move a node. The longest hold is 12 cycles for an owner op (up to three cycles
for pops in flight, six in the pipeline and the reschedule of a create or
install) and 4 for a touch (S3 to S5 and the queue head), as long as
``m_gnt_tready_i`` and the wheel's insertion port stay high. Every hold is
followed by a turn of at least 8 cycles of class choice.

Run state and attention
-----------------------

=================  ===========================================================
Change             Cause
=================  ===========================================================
to in pipeline     a live pop returns, or an attention or command op issues
to scheduled       retire with an insertion, or retire of a touch or a command
                   op that found the flow scheduled, except a touch whose node
                   popped meanwhile, which leaves the state to that pop
to idle            retire with backlog 0, a dead slot or a destroy
to blocked         retire with no open path
=================  ===========================================================

The server scans the bitmap from one past the last served slot. Its result is
three cycles old, so S0 checks that the bit is still set and the slot is not in
the pipeline. The bit is cleared when an attention op issues, again at S4 by a
pop or attention op, and at retire by an op that leaves the flow scheduled
(see "Cancel rule"). The retire clear drops a doorbell set of that cycle and
keeps an event-lane set. A command or spill op that found the flow scheduled
does not clear at retire. A command op does not clear at S4 either, because a
command does not decide whether the flow should run, and a wake set while a
failed command was in the pipeline must survive for the flow created next.
Clearing at issue lets the next scan move on within the same 64-bit group.

Lane model rules
~~~~~~~~~~~~~~~~

The grant lane model in ``doc/models.rst`` gives seven rules, each with the
counterexample that breaks it. We meet them as follows.

====  ==========================================================================
Rule  Where it is met
====  ==========================================================================
G1    ``atr_db`` sets attention for an idle or in-pipeline flow, and the op in
      the pipeline sees the set through its S0 to S4 compare (``attn_hit`` in
      ``atr_sched``, ``s4_hit`` in ``atr_sched_decide``).
G2    The S4 decision turns idle or blocked into an insertion at ``now_i`` when
      the compare saw a set. A set before S0 comes with a table write that the
      op reads, so the S4 clear never drops a wake the op has not read.
G3    The bitmap lets a clear win over a set in the same cycle, but the op that
      clears (at issue or in S4) counts that set in its own compare. The wake
      is then carried by the op's return to the ready list instead of the bit.
      The clear at retire wins only over a doorbell, and the op leaves a node
      whose pop reads the count.
G4    The event lane sets attention for a blocked or in-pipeline flow, and the
      compare of G1 applies.
G5    An attention op issues only when its slot is not in the pipeline. The
      server waits on such a slot instead of clearing it, hides kept slots,
      and after the retry wait sees the retry target alone. A scheduled slot
      gets a touch, which writes nothing and moves the node only to ``now_i``.
G6    Each publisher looks up the run state in its write cycle, and the tables
      are write-first (see "Cancel rule"). ``atr_db`` does so since its
      attention moved from decide to the write cycle.
G7    A wake decides like a pop: blocked when there is backlog but no open
      path, idle only with no backlog, and the same cancel rule.
====  ==========================================================================

PACE
----

PACE has one word per slot in four banks. The row is ``slot >> 2`` and the bank
is the XOR of all 2-bit fields of the slot. Slots that share their low bits,
for example when the class is taken from the flow ID, are then still spread over
the banks. A run of ops on one bank is served at one op every two cycles, so a
plain ``slot[1:0]`` would let such a class halve the lane. The minimal build
word is 264 bits.

=================  ====  ===========================================
Field              Bits  Use
=================  ====  ===========================================
``live``           1     flow exists
``flow``           16    flow ID, returned in the grant
``gen``            8     generation, returned in the grant
``profile``        4     active profile
``class_id``       3     ready list
``npaths``         4     path count
``granted``        32    Gf, bytes granted to the flow
``vtime``          56    v, UQ32.24 cycles
``last_start``     56    start time of the last grant
``last_budget``    20    budget of the last grant
G per path         32    bytes granted on the path
start per path     32    ``time_ns[31:0]`` of the last grant that found
                         the path empty
=================  ====  ===========================================

G and the start time are kept here because GRANTED has no read port for this
unit. Credits and probe state live in a table of their own (below), so the
minimal build carries none of them. Each bank has a two-entry write buffer. Retire writes into the buffer of
its bank, replacing the entry of the same row if one waits. An entry drains in
a cycle when its bank is not read. S0 does not read a bank whose buffer is full,
which bounds the buffer and lets a single bank sustain one op every two cycles.
A read that finds its row in the buffer takes the buffered word in S1. No other
forwarding is needed, because a slot is in the pipeline at most once and the
next op on it issues after the previous one has retired.

Path-choice table
-----------------

With the path unit, ``atr_path_choose`` keeps one row per slot in an ``atr_sram_1r1w``
(4,096 x 112 bits with eight paths). It is read in S1 with PARAM and written at
retire by data grants (new credits), probe grants (the sent ``probe_seq``) and
creates (all 0). A slot is in the pipeline at most once, and the next op of a
slot reads at least two cycles after the previous one wrote, so the table needs
neither a write buffer nor forwarding. It is not swept at reset, because a row
is read only for a live flow and every create writes it.

=============  =========  ===========================================
Field          Bits       Use
=============  =========  ===========================================
``credit``     12 x path  signed credit of the weighted round robin
``sent``       2 x path   ``probe_seq`` of the last probe grant
=============  =========  ===========================================

Path unit modules
-----------------

The path unit is three modules, one in the event lane's modify stage A, one
at its publish and one in the decision stages of the grant lane:

.. list-table::
   :header-rows: 1

   * - Module
     - Lane and stage
     - Takes
     - Gives
   * - ``atr_path_health``
     - event lane, modify A
     - the op's kind, path and ``t32``, whether its timer check found a probe
       due, and the flow row, path row and verdict of the common modify logic
     - those rows and verdict with the health, eligible bit, timeout count,
       ``probe_seq``, ``progress`` and entropy of the path, and the failed,
       recovered and probe flags
   * - ``atr_path_score``
     - event lane, publish
     - the eligible set and path rates of the final flow row
     - the eight scores of PARAM_FLOW
   * - ``atr_path_choose``
     - grant lane, S1 to S5
     - the slot (S1), PARAM_FLOW weights and scores and PARAM_PATH probe
       fields (S2), the open set (S3), the row update of the final decision
       (S4: data grant, probe grant, create or install with its restored row)
     - the one-hot data path and the probe path (S3), the row as read for an
       evict record (S4)

Class choice
------------

Each class has a signed deficit. The current class keeps the turn while its
ready bit is set and its deficit is positive. Otherwise the next ready class
with a positive deficit takes it. When no ready class has credit, every ready
class adds its quantum, every other class drops to 0, and the next ready class
is popped in the same cycle. A grant charges its budget to its class at retire,
about 8 cycles after the pop, so a class can overshoot by the grants in flight.
The overshoot carries into its next round. A quantum of 0 counts as 1.

The grant of a wake is charged too, although class choice did not pick it, and
any number of flows of one class can be woken between two refills. The rules
above therefore give the deficit no lower bound. It is kept in 26 bits and a
charge saturates at -2^25 bytes, so a class charged more than 32 MB past its
credit is excused the rest. A refill comes only when no ready class has credit,
so no deficit exceeds the largest quantum. Every deficit thus lies between
-2^25 and 2^20 - 1 bytes.

The ready bits reach the choice late in the cycle, so the rest of its inputs are
registered: a credit flag per class and masks of the classes from and after the
current one. Two priority encoders over the masked and the full ready set take
the place of a rotation.

Commands
--------

Commands from ``atr_db`` wait in a one-entry hold register and run through the
pipeline as ops, in order with the flow's decisions. A command with a failed
status changes nothing and only produces its completion. A create writes a
fresh PACE word (``v = now << 24``) and clears GRANTED on every path. A modify
changes the profile and class. A destroy clears ``live`` and leaves a wheel
node in place, so a destroyed scheduled slot stays scheduled until the node
pops and is judged. A create on such a slot keeps it scheduled for the same
reason. Completions leave through a four-entry queue in command order.

A destroy's completion must not be readable while a grant of the destroyed
generation still waits in the grant queue (8 entries) for ``m_gnt``. Each
completion entry therefore holds a count of the grants queued ahead of it,
taken at its retire for a destroy that passed and 0 otherwise, and every grant
taken on ``m_gnt`` lowers every nonzero count by one. The count taken at the
retire leaves out a grant taken in that same cycle. The head leaves only
with a count of 0. The retiring destroy pushes no grant and no grant of its
flow is decided after it, so the count covers every grant of the generation.
The hold costs a destroy at most the eight grants ahead of it, and the
completions behind it wait in order. A destroy of a failed ID, which the spill
unit completes without the lanes, takes no count. A grant of that generation
decided before the flow's evict and still queued behind an ``m_gnt`` stall
that outlasts the failed write-back can therefore follow its completion.

Spill ops
---------

An evict or an install arrives in the command hold register with its
``spill_op_t`` and issues under the command rules, so it waits while its slot
is in the pipeline and, for a scheduled slot, until no pop is outstanding. It
produces no completion.

An evict reads PACE and the path-choice row as any op. At retire it writes PACE
back with ``live`` cleared, and the slot goes idle. A scheduled slot keeps its
node, which is freed when it pops, as after a destroy. The record register is
loaded at retire, and the 16 beats leave from it on ``evict_beat_*``. A later
evict waits in the hold register until the last beat has left.

Install beats are taken from ``install_*`` into a restore register
(``sched_restore_t``) while it is free. The install op issues once the last
beat is in and the event lane has published the same install
(``event_installed_i``, one pulse per install, kept in a flag until the op
issues). Its attention wakes the flow, which is granted at once when it is due
and otherwise inserted at its due, and a grant reads PARAM_FLOW and
PARAM_PATH, which hold the previous occupant's values until that publish. At
retire it writes PACE, every GRANTED entry of the build and the path-choice row
as plain writes, frees the register, sets the slot's attention bit, so the
attention server wakes a flow with backlog, and pulses ``install_done_o``. An
install that finds its slot scheduled keeps the node, whose due is the previous
occupant's, and sends a reschedule to the restored due through the insertion
queue. The
event lane holds every other op of the slot until that pulse, so replays and
timer checks read the restored GRANTED entries, and ``atr_spill_merge``
completes the spill unit's handshake of the last beat on it, so parked events
replay only then. The record layout and its
split with the event lane are in ``doc/host.rst`` ("Record beats"), and the
order of the three lanes' parts in ``doc/interface.rst`` ("Install
sequence").

Init sweep
----------

After reset the unit clears PACE (``Flows / 4`` cycles, all banks together)
and GRANTED (``Flows`` cycles) and raises ``init_done_o`` after ``Flows``
cycles. The run state and the bitmap are reset flops. ``cmd_ready_o``,
``m_gnt_tvalid_o`` and ``whl_pop_valid_o`` stay low until then.

Counters
--------

``cnt_inc_o[21]`` and ``cnt_inc_o[26]`` pulse with each data grant transfer on
``m_gnt``, and ``grant_bytes_o`` carries its budget in that cycle.
``cnt_inc_o[22]`` pulses with each probe grant transfer. Refused reschedules
are counted by the wheel.

Timer arming
------------

A data grant that finds its path empty (``G = C``) stamps the op's
``time_ns[31:0]`` into the path's GRANTED start time at retire. In that cycle
the scheduler asks the timer unit to arm the flow.

=================  ===  =====  ==============================================
Port               Dir  Width  Meaning
=================  ===  =====  ==============================================
``arm_valid_o``    out  1      a grant found its path empty, one per clock
``arm_slot_o``     out  12     flow slot
``arm_time_o``     out  32     the start time written to GRANTED
=================  ===  =====  ==============================================

The request has no ready. It is made at most once per clock, and the receiver
must take it in that cycle.

Latency
-------

======================================================  ======
Path                                                    Cycles
======================================================  ======
pop result to S0 (pop queue empty)                      0
S0 to retire and wheel insertion                        5
PARAM_FLOW and PARAM_PATH read (S1) to wheel insertion  4
retire to grant valid on ``m_gnt``                      1
same-flow round trip with ``atr_wheel``, pop to pop     9 to 10
======================================================  ======

The round trip was measured with a lone flow due again at once. With the wheel
contract model (pop latency 2, insertion to ready 1) it is 8 to 9 cycles.

The event lane writes PARAM at most 20 cycles after an event's beat, and an S1
read in the write cycle returns the new entry, so an insertion that goes to the
wheel at its retire (cycle T) reflects every event whose beat transferred at
T - 24 or earlier. A queued insertion meets the same rule through the late-write
compare ("Late writes").

Assumptions on neighbours
-------------------------

* A unit that sets attention writes its table (PARAM_FLOW, PARAM_PATH or
  DOORBELL_COUNT) in the same cycle, and looks up the run state in that cycle.
  A lookup in an earlier cycle can miss a pop that issues in between.
* PARAM_FLOW, PARAM_PATH and DOORBELL_COUNT are write-first
  (``WRITE_FIRST`` on their ``atr_sram_1r1w`` instances in ``atr_top``).
* ``atr_db`` sets attention for an idle or in-pipeline flow. The event lane
  sets it for a blocked or in-pipeline flow, for a scheduled flow when the gap
  fell by more than a quarter, and for a flow in any run state with a probe
  request.
* ``atr_wheel`` lowers ``ready_o[c]`` in the cycle after the pop that empties
  list ``c``, and returns pops in order.

Verification
------------

The testbench ``dv/unit/sched/tb_atr_sched.sv`` plays the event lane, the
doorbell path and the register unit around the real 1R1W tables, write-first
as in ``atr_top``. It checks
every grant with the reference model (budget, path, entropy, generation and
window) and the pacing from the spec. The tests run with ``atr_wheel`` or with
a contract model of the wheel that adds release jitter of up to 7 cycles,
refuses 20% of reschedules and holds insertions back on 20% of cycles.

========================  ======================================================
Test                      Checks
========================  ======================================================
``sched_rate``            10,000 grants of a lone flow at 1, 10, 100, 400 and
                          800 Gb/s: rate within 0.1%, every spacing within 8
                          cycles of budget x gap, round trip at most 12 cycles
``sched_drr``             byte shares of three classes with quanta 16, 32 and
                          64 KB within 1% of the quantum ratio, grants on at
                          least 95% of cycles
``sched_drr_random``      ``atr_sched_drr`` alone against a model of the rules
                          above, every pop and every deficit for 200,000
                          cycles of random readiness, quanta and charges, with
                          bursts of 64 KB charges that reach the floor
``sched_drr_wakes``       640 charges of 64 KB to a ready class while another
                          holds the turn, as when its flows are woken together:
                          the deficit stops at the floor and the class gets no
                          turn from it
``sched_gating``          doorbell, window and eligibility gating, a doorbell
                          and an ACK publish raced against the idle and blocked
                          decisions at 12 offsets behind the pop, and at 12
                          offsets from two cycles before the due time, so that
                          a publish lands in the pop's issue cycle
``sched_stall``           random backpressure, then a 2,000-cycle stall of a
                          lone 800 Gb/s flow: bytes in the next 1,000 cycles
                          within the rate plus ``burst_cycles`` and two grants,
                          pacing of the next 2,000 grants
``sched_commands``        failed commands, destroy and create of a scheduled
                          slot, destroy of a blocked flow, modify of the class,
                          grants going on while completions are held back, a
                          reschedule after an eightfold gap drop
``sched_mix``             64 flows with random doorbells, ACKs, gap changes,
                          commands and backpressure, then every backlog drained
                          and every run state consistent with the wheel nodes
``sched_reset``           two resets in mid-traffic, each followed by the init
                          checks, then service of 16 new flows
``sched_paths``           4,000 grants of one flow with eight weights and scores:
                          every path against the weighted round robin of the
                          testbench, shares within 0.005 of ``e / sum(e)``, then
                          two paths leaving and rejoining the eligible set, a
                          window with room for two grants and one packet,
                          every path closed and reopened by a wake
``sched_probe``           twelve requests on a flow due again at once, each
                          answered by exactly one probe grant, every path failed
                          on an idle and on a blocked flow (probes only, the
                          flow settles and data resumes on the recovered path),
                          a request on a flow waiting in the wheel, a request
                          after destroy
``sched_storm``           four flows at 100 Gb/s keep every grant spacing within
                          32 cycles of budget x gap while a doorbell, and then a
                          publish, is written in the retire cycle of every op of
                          two busy flows, and then while eight flows waiting in
                          the wheel get a gap fall every other cycle
``sched_model_*``         the mix with 4,096 flows and pop latency 3, the mix
                          with pop latency 1, the gating test with pop latency 3
``sched_model_refused*``  with every reschedule refused, a kept install and a
                          kept create retried 256 to 320 cycles apart and
                          granted within 320 of the last refusal, four kept
                          creates in turn, and (``_stream``) a kept create
                          still retried while fresh gap falls are refused
                          every 200 cycles, (``_scan``) a kept create retried
                          within 438 cycles of each refusal while every other
                          slot from the server's pointer round to it wants a
                          touch, and (``_load``) one refused gap fall, then
                          one every 100 cycles over 32 flows with a pop every
                          clock: kept set empty within 913 cycles of the
                          refusal, no fresh reschedule kept after the first
                          take, every move handed to the wheel, and
                          (``_drain``) forty kept slots drained while an idle
                          flow rung at the first take is granted within 191
                          cycles
``sched_model_insert*``   gap writes 1 to 24 cycles after a gap fall that
                          moves a node, insertions held back on 30% of
                          cycles: every insertion with a computed due uses
                          the gap of the last PARAM_FLOW write at T - 4 or
                          earlier, or of a later one
``sched_spill``           evict of an idle flow against the reference's
                          record, no grant for the evicted slot with attention
                          and a count ahead, install then evict of a record
                          with random bits round-trips the grant-lane bits, a
                          reinstall with a held count woken by the install
                          alone, evict of a flow waiting in the wheel whose
                          node is then freed without a grant, and its reinstall
``sched_late``            a probe request and a gap fall to an eighth, each
                          written in S2, S3, S4 and S5 of the decision that
                          sends a 1 Gb/s flow 12,600 cycles into the wheel: the
                          probe grant within 24 cycles of that decision's
                          retire (64 for S5), the data grant kept at its due,
                          and the next data grant within 24 cycles of the due
                          the gap fall gives
``sched_wake_spacing``    a lone 800 Gb/s flow with 64 KB budgets woken 64
                          times from idle by a doorbell of two quanta, at
                          random offsets from the fine slots: the wake's
                          grant and the next within 8 cycles of budget x gap
``sched_evict_churn``     a 10 Gb/s flow with backlog evicted 24 times while
                          it waits in the wheel, its node taken by a create
                          and evict of the slot's next flow, and installed
                          again 50 to 600 cycles later: no spacing below
                          budget x gap less 8 cycles, the first grant after
                          an install that found the due 100 or more cycles
                          ahead within 19 cycles after that due, 40 grants
                          paced after the last install, and a record whose
                          last grant lies 2^31 + 5,000 cycles back granted
                          within 100 cycles of its install
``sched_destroy_held``    48 flows at 800 Gb/s keep ``m_gnt`` busy while a
                          flow with 256-byte budgets in a class of its own is
                          created, rung and destroyed 80 times, with ``m_gnt``
                          stalled for 5 to 400 cycles and then throttled, or
                          throttled to 5% to 40% of cycles: no grant of the
                          destroyed generation taken after its completion
                          left the lane, and at least 8 destroys with such a
                          grant taken after the destroy retired
``sched_path8_*``         rate, gating, commands, mix, paths, probe, spill,
                          storm, late, wake spacing, evict churn and destroy
                          held with eight paths and the path unit
``sched_progress_fine``,  one flow at 16 flows, two paths and 8 + 8 slots under
``sched_failover_*``,     the latency proofs' assumptions, with their grant and
``sched_probe_bound_*``   probe bounds checked in every cycle (see "Latency
                          checks in simulation" in ``doc/formal.rst``)
========================  ======================================================

The path reference in the testbench is written from the specification. It
holds the credits, G, C, windows and eligibility of each flow under test and
predicts the path of every data grant, the path of every probe grant and which
grants arm the timer. Without the path unit it expects path 0 and no probe
grant, so ``sched_probe`` checks there that a probe request is ignored.

Concurrent assertions in the RTL cover the AXI4-Stream rules on ``m_gnt``, held
completions and insertions, no data grant before ``v >> 24``, a destroy's count
of grants ahead never above the grants queued, no grant of a destroyed
generation on ``m_gnt`` while its completion is presented, a slot in the
pipeline at most once except beside a touch, pops only of scheduled slots or of
a slot held by a touch, no pop beside an owner op, no pop request while a
reschedule is queued, a reschedule handed to the wheel only with no pop in
flight, one touch at a time and no write by a touch, an attention clear at
retire only for an op that leaves its slot scheduled and never beside the op's
own set, the budget within the backlog, no data grant on a closed path, exactly
one path chosen among the open ones, a probe grant only for a request not yet
sent, with budget 0, recorded as sent and leaving PACE and GRANTED alone, and
an arm request only with the GRANTED start-time write of an empty path. For the
spill ops they cover evict beats held under back-pressure, one evicted record
at a time, no grant, insertion or GRANTED write from an evict, an install op
only once all its beats are in, and the last flag on the 16th beat.

The spill test plays the doorbell path's side of an evict (the generation and
count it found) and of an install (the restored count, with the held count
applied, written to DOORBELL_COUNT before the install arrives). It builds each
expected record from the reference model and the path reference, and takes
virtual time, the last start and budget from the record read, because the
reference does not model them. These three fields are checked only by the
round trip of a record with random bits.

Not covered: an install that finds its slot still scheduled, because the
evicted flow's node has not popped yet, and evicts and installs under random
traffic. Credit saturation (the tests never drive a credit near its
bounds), a pop that finds an early node after a destroy and create (the
minimal build cannot reach it, because a create sets ``v`` to the current
time), and refusals by the real wheel in a directed test are not covered
either.

Results
~~~~~~~

All tests were run under Verilator 5.052 with ``--assert`` and
``+verilator+rand+reset+2`` at the seeds in ``dv/unit/sched/test.mk``, and all
passed. The figures they print:

==================================  ==========================================
Measure                             Result
==================================  ==========================================
lone-flow rate error                at most 0.003% at the five rates
spacing error against budget x gap  at most 7 cycles
same-flow round trip                9 to 10 cycles with ``atr_wheel``
lane use, three saturated classes   39,298 grants in 40,000 cycles
class shares (1 : 2 : 4)            0.1427, 0.2858, 0.5715
bytes in 1,000 cycles after stall   331,776 against a bound of 335,278
==================================  ==========================================

After the path choice was added, every test above was run again except the
three ``sched_model_*`` tests. In the minimal build ``sched_paths`` (4,166 data grants, all on path 0, every
arm request predicted) and ``sched_probe`` (probe requests ignored, no probe
grant) passed, and ``sched_rate``, ``sched_gating``, ``sched_commands``, ``sched_mix``,
``sched_drr``, ``sched_stall`` and ``sched_reset`` passed again, with the same
rate, spacing and round-trip figures.

With eight paths and the path unit, ``sched_path8_probe``, ``sched_path8_paths``,
``sched_path8_rate``, ``sched_path8_gating``, ``sched_path8_commands`` and
``sched_path8_mix`` passed. Every data grant of ``sched_path8_paths`` took the
path the testbench predicted, and the eight path shares over 4,000 grants were
within 0.0002 of ``e / sum(e)``. The lone-flow rate error stayed at most 0.003%,
every spacing within 7 cycles and the same-flow round trip 9 to 10 cycles
(``sched_path8_rate``), as before, because the path choice adds no stage.
``sched_path8_probe`` saw 19 probe grants, 16 of them in place of a popped
data grant, 2 from wakes and 1 from an attention op on a scheduled flow.

After the evict and install ops were added, ``sched_spill`` (828 checks) and
``sched_path8_spill`` (902 checks) passed, each with four records evicted, and
``sched_rate``, ``sched_gating``, ``sched_commands``, ``sched_mix``,
``sched_probe``, ``sched_path8_paths``, ``sched_path8_commands`` and
``sched_path8_mix`` passed again, with the same rate, spacing and round-trip
figures. ``sched_drr``, ``sched_stall``, ``sched_reset`` and
``sched_path8_probe`` passed with the ops in place, one change before the
evicted record was cut to the grant lane's own fields, and were not repeated
after it. ``sched_paths``, ``sched_path8_gating`` and the three
``sched_model_*`` tests were not run. ``make lint`` and ``make elab`` are clean
with the ops in place, and the 23 tests of the minimal top-level suite
(``TOP_TESTS``) passed with the new ports tied off in ``atr_top``. The grant
proofs ``grant_doorbell``, ``grant_publish`` and ``grant_ownership`` passed
again at their depths. ``grant_wayback``, ``grant_progress`` and
``grant_tight`` were not repeated, and no synthesis run has been made.

After the retire clear and the pop turn were added, all 22 tests in the table
passed (``sched_model_*`` included), with the rate, spacing, round-trip, class
share and stall figures above unchanged. That version dropped event-lane sets
at retire as well. Once those were kept, ``sched_storm``,
``sched_path8_storm``, ``sched_commands``, ``sched_gating``, ``sched_mix``,
``sched_probe``, ``sched_path8_probe`` and ``sched_path8_mix`` passed again,
and the other 14 were not repeated. ``sched_path8_probe`` again saw 19 probe
grants, 16 from pops, 2 from wakes and 1 from an attention op on a scheduled
flow.

In ``sched_storm`` the doorbells in the retire cycles set attention 1,333 times
and started no attention op on a scheduled flow, and the four 100 Gb/s flows
kept every spacing within 5 cycles of budget x gap (125 cycles). The publishes
in the retire cycles set attention 1,393 times and started 696 attention ops
on scheduled flows, and the gap falls started 915. In both phases the worst
spacing was 139 cycles, which is the pop turn at work.

The same test fails on the RTL before the change, with 944 and 951 attention
ops and spacings of up to 177 cycles in the two retire phases, and up to 1,516
cycles in the gap-fall phase. With the retire clear of both ports but without
the pop turn (a copy of the RTL, built once) the retire phases passed and the
gap-fall phase failed, with worst spacings of 277 to 1,004 cycles. The test
bounds the spacing by 32 cycles over budget x gap, which the changed RTL meets
with a margin of 18.
``make lint`` and ``make elab`` (both top-level builds) are clean with the
change, and it has had no synthesis run. Its new logic is a slot decoder into
the attention bitmap from S5 flops, one slot compare on the doorbell port and a
4-bit counter beside class choice.

After the touch and the early-pop recompute replaced the
reschedule op, all 24 tests of the table passed (``sched_model_*`` and
``sched_late`` included) at their seeds, with the rate, spacing and round-trip
figures above unchanged. In ``sched_storm`` the publishes in the retire cycles
set attention 1,916 times and started 584 touches, the gap falls started 440,
and the worst spacing of the four 100 Gb/s flows was 129 to 130 cycles in the
two retire phases and 132 to 134 in the gap-fall phase (125 cycles of budget x
gap), against 139 before. The touches moved 9 nodes in all and the wheel
refused none. A first version that moved the node of every touch on a flow more than 8
cycles ahead made 397 reschedules there, 153 of them refused, and spacings up
to 135 cycles. The longest hold of class choice was 4 cycles in ``sched_storm``
and 7 in ``sched_mix``, where commands run among the traffic.
``sched_path8_late`` saw each probe request written in S2 to S5 leave as a
probe grant 19 to 21 cycles after the retire of the decision it met. Each gap
fall gave a second grant 1,575 to 1,582 cycles after the first, against 1,572
from the new gap and 12,583 from the old. The same test on the RTL before the
change (a copy, built once) fails every S2 to S4 case: no probe grant within
its 400-cycle wait, and the second grant 12,585 cycles after the first.

On the final RTL the top-level tests ``top_pacing_800g``, ``top_incast``,
``top_paths_fail`` and ``top_paths_all_fail`` passed, ``top_incast`` with none
of its 9,557 insertions missing an event 24 or more cycles old, and ``make
lint`` and ``make elab`` are clean. The grant mutant rows M029 to M032, M034
and M045 were killed by their tests on a version between the first touch and
the final one.

Verilator ``-Wall`` and slang are clean on the unit with 1, 2 and 8 paths,
except for the unused-parameter warnings that Verilator raises on the shared
packages. The Yosys elaboration check was clean at 4,096 flows with 1 and 8
paths before the path choice was added and has not been repeated on the unit
since. No synthesis or timing run has been made, so the 2.60 ns budget of the
new S2 to S4 logic rests on its depth (a 12-bit add in S2, one 12-bit compare
and an eight-input AND in S3, a 12-bit subtract in S4), not on a timing report.

After the retry went ahead of the attention scan and fresh reschedules were
kept only after a refusal, all 30 tests of the table passed at their seeds,
``sched_model_mix`` at 4,096 flows included. In ``sched_model_refused_scan``
the kept create was retried 269 cycles after each refusal (bound 438) while
156 touches of other slots were served, and its first grant came 276 cycles
after the last refusal. In ``sched_model_refused_load`` the first retry was
taken 277 cycles after the refusal, at most 3 slots were kept, the kept set
was empty after 416 cycles (bound 913), no slot was kept after that and every
one of the 32 moves reached the wheel, the slowest 413 cycles after its
publish. Both tests fail on the RTL before the change, as the review rows F-8
and F-3 give. ``sched_model_refused_stream`` and ``sched_model_refused_busy``
gave the same figures as before (retries 267 cycles apart, all kept slots
taken 508 cycles after the last refusal, 329 cycles refusal to refusal with a
pop every clock). ``make lint`` and ``make elab`` are clean. No top-level test
was run on this change.

After queued insertions began to watch the PARAM_FLOW writes, early pops began
to take the new due whichever way it moves, and the attention server began to
give its own candidate a turn after each retry, these tests passed at their
seeds: ``sched_rate``, ``sched_gating``, ``sched_commands``, ``sched_mix``,
``sched_probe``, ``sched_spill``, ``sched_storm``, ``sched_late``,
``sched_path8_probe``, ``sched_path8_late``, ``sched_path8_churn``,
``sched_model_mix_lat1``, ``sched_model_gating_lat3``, the six
``sched_model_refused*`` tests and ``sched_model_insert_rule``. The others in the table were not run. The
rate, spacing and round-trip figures above are unchanged, and ``sched_late``
gave second grants 1,575 to 1,582 cycles after the first (1,572 expected) and
probe grants 19 to 21 cycles after the retire, as before. In
``sched_model_refused_drain`` the forty kept slots drained 586 cycles after the
first take (bound 3,792) and the idle flow's grant came 18 cycles after its
doorbell (bound 191). On the RTL before the change (a copy, built once) the
same test fails: the grant came 596 cycles after the doorbell, 10 cycles after
the drain ended. ``sched_model_insert_rule`` checked 555 insertions, 26 of
which waited in the queue past a write of their slot that came after their read
and by T - 4, and none failed. The same test on the RTL before the change (a
copy, built once) fails 5 of 559 insertions, each a queued insertion one cycle
late with a write one cycle after its read. ``sched_model_refused_load`` emptied the kept set 540 cycles
after the refusal (416 before, bound 913), ``sched_model_refused_stream`` kept
retries 267 cycles apart against its new target of 438 and took its first
grant 456 cycles after the last refusal (366 before, bound 1,558), and
``sched_model_refused_scan`` retried 269 cycles after each refusal (bound 438).
``make lint`` is clean. No synthesis run has been made, so the claim that the
late-write compare and the turn flop add nothing to the long paths rests on
their depth (a 12-bit compare per queue entry from flops into the due fields,
and one flop into the select of the scan's input), not on a timing report.

After wakes took the early path and their ``now`` two cycles back, destroy
completions began to wait for the grants queued ahead of them and a ``v``
2^25 cycles or more ahead began to count as behind, all 47 tests of
``dv/unit/sched/test.mk`` were run at their seeds. 45 passed and
``sched_progress_fine`` and ``sched_failover_probe`` failed on ``Progress_A``
as before, at a different grant (see "Latency checks in simulation" in
``doc/formal.rst``). The rate, spacing and round-trip figures above are
unchanged. ``sched_wake_spacing`` and ``sched_path8_wake_spacing`` gave
spacings of 252 to 259 cycles after a wake against 251.66, where the RTL
before the change gave 254 to 261, 11 of 64 more than 8 cycles over.
``sched_evict_churn`` found all 24 installs ahead of the due and no spacing
short of budget x gap less 8 cycles, where the RTL before the change granted
at every install and had 24 spacings short of that (the 20 reported first
grants came 346 to 985 cycles before the due). Its last install, of a record
whose last grant lies 2^31 + 5,000 cycles back, was granted 32 cycles later,
where the RTL without the stale test gave no grant in 2,000 cycles. ``sched_destroy_held``
saw 20 of its 80 destroys with a grant of the destroyed generation taken after
the destroy retired and none after its completion, where the RTL before the
change let 16 such grants follow the completion. ``make formal-grant_progress``
passed at depth 43 (760 s) on the first version of the change, before a wake
without backlog was kept from the early path and before the stale test, and
was not repeated. ``make lint``, ``make
elab-min`` and ``make elab-default`` are clean. No synthesis run has been
made, so the claim that the new compare in S1 (DOORBELL_COUNT against Gf)
and the completion counts add nothing to the long paths rests on their depth,
not on a timing report.
