Register block and doorbell path
================================

Two units sit on the software side of the engine. ``atr_csr`` is the AXI4-Lite
register block with the command and completion queues, the profiles, the
counters and the interrupt. ``atr_db`` is the doorbell path, which owns the
producer counts and puts doorbells and flow commands into one order. The
register map and the doorbell rules are in the interface specification
(sections "Registers" and "Doorbells"). These notes describe how we built them.

Register block
--------------

Bus
~~~

The three request channels are captured in one-entry holding registers
(AW, W and AR), each with its own ready. A ready is high when its holding
register is empty and the block has left reset, so every ready is a flop
output and all of them are low during reset. The first clock edge after reset
sets the out-of-reset flop, and the handshake of an access presented in the
first cycle completes at the second edge.

One access is executed at a time, in the cycle after its request is complete:

* a write executes once both AW and W are held and no response is pending;
* a read executes once AR is held, no AW is held and no response is pending.

A held write address therefore blocks a read until its data beat arrives,
which gives the write-first rule when both are pending. The response (B or R)
is registered and held until its handshake. An access takes three cycles from
request to response when the master is always ready.

The decode is done on the held address in the execute cycle. An unaligned
address is treated as unmapped. A write applies only when the address is
mapped, writable and ``wstrb`` is ``4'hF``, and it then responds OKAY. Any
other write responds SLVERR and changes nothing. Reads of the write-only
registers (``CMD_PUSH``, ``PROFILE_COMMIT``, ``COUNTER_CLEAR``) return 0 with
OKAY and have no effect.

Optional units
~~~~~~~~~~~~~~

The page 0x0300 to 0x03FC belongs to the optional units, and ``atr_csr``
decodes none of it. It passes the held write address and data
(``ext_write_addr_o``, ``ext_wdata_o``) and the held read address
(``ext_read_addr_o``) to ``atr_top``, where every unit answers with a hit
for its own writable or readable offsets (``ext_write_hit_i``,
``ext_read_hit_i``) and its read data (``ext_rdata_i``). A write in the page
applies only on a write hit, with the usual strobe rule, and ``ext_write_o``
is then high for its execute cycle. A read returns ``ext_rdata_i`` on a read
hit. Anything else in the page is unmapped, so the registers of a unit that
is not in the build read as SLVERR. The hits and read data must depend on
nothing but the addresses and the unit's own flops. The event ring answers
0x0340 to 0x036C in both builds.

Queues
~~~~~~

Both queues are ``atr_fifo`` instances of 16 entries in flops.

.. list-table::
   :header-rows: 1

   * - Queue
     - Width
     - Written by
     - Read by
   * - command
     - ``cmd_t`` (93 bits)
     - a ``CMD_PUSH`` write that applies, with ``CMD_ARG0`` to ``CMD_ARG2``
     - ``cmd_o`` to the event lane
   * - completion
     - ``cpl_t`` (29 bits)
     - ``cpl_i`` while ``cpl_ready_o`` is high
     - a ``CPL_DATA`` read that finds an entry

A push to the full command queue responds SLVERR and sets ``IRQ_STATUS[1]``.
``cpl_ready_o`` is the completion queue's not-full flag, so completions wait
upstream while it is full. A ``CPL_DATA`` read takes the head as it stands at
the start of the execute cycle, so a completion pushed in that cycle is left for
the next read. The opcode field of a command is copied from ``CMD_PUSH[1:0]``
without a check, because opcode 0 must reach the event lane to come back as
BAD_ARG.

With the spill unit the head of the command queue is held until the unit's
lookups have decided every ``s_fb`` and ``s_db`` beat that transferred up to
the address handshake of its ``CMD_PUSH`` write. Two counters keep the beats
that have transferred and are not yet decided (at most four events and two
doorbells, counting the register on the decision pulses). The pending write
takes their values as they stand after the cycle of its address handshake, with
that cycle's beat and decision counted, each queue entry takes the pending
write's values after the push cycle, with that cycle's decision counted, and
every decision counts down each of them by one, down to zero. Beats are decided in port order, so an entry at zero has had
every earlier beat decided, and ``cmd_o`` is offered only then.

Profiles
~~~~~~~~

``atr_csr_profiles`` holds 16 shadow and 16 active copies as ``profile_t``
flops, all reset to 0. A shadow write updates the fields of one word. A
``PROFILE_COMMIT`` write copies every selected shadow to its active copy at the
same clock edge, and ``profile_o`` is the active copies straight from the flops.
Bits that the word table does not list are not stored and read 0.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

The 32 counters are flops. ``cnt_inc_i[i]`` adds 1 to counter ``i`` in the
same cycle and stops at 2^32 - 1. Counter 26 adds ``grant_bytes_i`` when its
bit is set and wraps. A ``COUNTER_CLEAR`` write zeroes all of them in its
execute cycle and drops the increments of that cycle.

``IRQ_STATUS`` takes ``irq_set_i`` on all five bits and the block's own sets
on bits 0 (completion pushed) and 1 (command overflow). The next value is
``(status & ~clear) | set``, so a set wins over a write-one-to-clear in the
same cycle. ``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` from flops.

Doorbell path
-------------

The doorbell path takes doorbells from ``s_db`` and passed commands from the
event lane and runs them as ops through one pipeline, one op per clock. It keeps
two 1R1W RAMs of ``Flows`` entries:

* DOORBELL_GEN: live bit, generation and the flow ID bits above the slot index,
* a copy of the producer count P, which the doorbell decision reads.

The DOORBELL_COUNT table in ``atr_top``, read by the grant lane, is written with
the same value whenever P changes. Storing the upper flow ID bits makes a
doorbell for another ID that maps onto a live slot fail the generation check.

Arbitration
~~~~~~~~~~~

Both inputs enter through ``atr_skid`` buffers, so ``s_db_tready_o`` and
``cmd_ready_o`` are flop outputs. Both are held low until the init sweep is
over. A command at the head goes ahead of a doorbell when the command output
queue has credit. The credit counts the commands in the three stages behind
issue and in the 4-entry output queue against its depth, so the pipeline never
stalls and the command output never holds up a doorbell. The same credit bounds
the doorbell wait: after four commands in a row the credit is spent until the
oldest one leaves the queue, and the doorbell takes the free cycle. A command
waits while the output queue is full, or while a spill op goes first. A command
at the head also waits for the doorbells that were already in the doorbell
buffer when it reached the head, so it never passes a doorbell that
transferred before its push.

With the spill unit the command input also carries the place of each evict
(``cmd_evict_i``), which the event lane sends after the evict's last micro-op.
The evict itself is taken from the spill unit at once and waits in a register
with the number of doorbells that reached the input with it or before it. It
issues once those doorbells have issued and its place heads the command input,
and it drops the place as it issues. A place takes no count of doorbells,
because its evict already waits for the doorbells ahead of it. Commands ahead
of the place issue while it waits, and commands behind it wait. An install
goes ahead of commands and doorbells.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - arbitration, read of both RAMs at the slot
   * - read
     - RAM data registered
   * - decide
     - forwarding, range, generation and count checks
   * - write
     - both own RAMs and DOORBELL_COUNT written, run-state lookup, attention,
       counter pulse, command pushed to the output queue

A doorbell in decide is rejected for range when ``flow >= 2^FlowSpaceLog2``,
for generation when the merged entry is not live or its generation or upper ID
bits differ, and ignored when ``count - P`` is not above 0 as a signed
difference. Otherwise P becomes the doorbell's count. Each doorbell pulses
exactly one of counters 17 to 20, one cycle after decide.

An accepted doorbell raises ``atn_valid_o`` in its write cycle, together with
the DOORBELL_COUNT write, when ``rs_state_i`` is RunIdle or RunPipeline in that
cycle. DOORBELL_COUNT is write-first, so a grant-lane op issued in the write
cycle reads the new count, and an op issued earlier still reads as in the
pipeline. A lookup one cycle earlier, in decide, misses a flow that is popped
in the write cycle: the flow still reads as scheduled, and the pop reads the
old count.

A command is applied in decide when its status is CplOk. A create sets the live
bit, the generation, the upper ID bits and P = 0, and writes 0 to
DOORBELL_COUNT. A destroy clears the live bit. Modify and failed commands
change nothing. The command enters the output queue in the write cycle, so it
is visible to the grant lane only after its DOORBELL_COUNT write has landed.

Forwarding
~~~~~~~~~~

An op reads the RAMs at issue and decides two cycles later, while the writes
land one cycle after decide. A read therefore misses the writes of the three ops
issued just before it: two have not reached their write cycle, and the third
writes in the cycle of the read, which returns the old entry. We keep the last
three writes (slot and full entry) in a shift register and merge the youngest
match over the RAM data in decide. Every op that changes a slot writes the whole
entry to both RAMs, so one history entry covers both. Back-to-back doorbells to
one slot thus see each other's counts at one op per clock, with no stall.

Spill ops
~~~~~~~~~

Evicts (``evict_*``) and installs (``install_*``, a ``db_install_t``) enter
through skid buffers of their own and go ahead of commands under the same output
credit. No doorbell issues while either waits at its skid output, so an install
takes effect before every doorbell accepted after it.

* An evict reads both entries, merged with the history as any op, clears the
  live bit, and passes the generation and P that it found to the grant lane
  beside the evict (``cmd_spill_o``).
* An install writes the live bit, the upper ID bits and the record's
  generation and count, and then takes its held count as a doorbell of the
  restored flow. The held count replaces P when its generation matches and it
  is ahead, and it pulses counter 17, 18 or 20 as a doorbell would. The one
  write carries the final P to DOORBELL_COUNT. An install raises no attention,
  because the grant lane sets it once the rest of the flow is restored.

Init sweep
~~~~~~~~~~

After reset the path writes zero to every slot of both own RAMs and of
DOORBELL_COUNT, one slot per cycle, and then raises ``init_done_o``. The sweep
takes ``Flows`` cycles.

Verification
------------

The unit testbenches are in ``dv/unit/csr`` and ``dv/unit/db``. All four runs
pass under Verilator 5.052 with assertions on and random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``csr_min``
     - minimal parameters
     - 8,430
   * - ``csr_default``
     - default parameters (BUILD value)
     - 8,425
   * - ``db_alias``
     - 64 slots, 128 flow IDs, 40,000 random cycles
     - 136,697
   * - ``db_direct``
     - 256 slots, 256 flow IDs, 20,000 random cycles
     - 77,676

The register test covers every register's reset value, read and write masks,
read-only and write-only behaviour, unmapped offsets, partial strobes, profile
commit, both queues, counters, the interrupt, the write-first rule, an access
in the first cycle after reset and a reset in mid-access. The testbench also
holds an ``atr_evt`` on the register hook, and checks the ring registers'
reset values, writable bits and read-only offsets, and the unmapped offsets of
page 0x0300. The telemetry offsets are checked as unmapped in the minimal
build only, because the testbench has no ``atr_tel``. A small C file
includes ``include/atr_regs.h`` through DPI-C. Its offsets, fields, counter
indices and codes are compared with ``atr_pkg`` and used for bus accesses.

The check counts of the two doorbell runs above are from the run with evict
places (``db_alias``: 303 evicts and 50 held counts applied, ``db_direct``: 104
and 22). The register runs were not
repeated, because nothing they build changed.

The doorbell test drives directed and random doorbells and commands, with
bursts to one slot and to two or three slots in turn, aliased IDs, late,
duplicated and half-space counts, backpressure on the command output and three
resets under traffic. It also evicts live flows and installs evicted ones, with
held counts ahead, behind and of another generation, and offers an install and
a doorbell of the same flow in one cycle. A reference written from the doorbell
and spill rules predicts every counter pulse, DOORBELL_COUNT write, attention
and passed op, including the entries that an evict passes on, and checks that
no doorbell accepted after an install issues before it. A stand-in of the event
lane sends each evict's place 0 to 24 cycles after the evict, and the bench
checks that every evict issues at its place, after every command that reached
the input ahead of the place, and that no command passes a place. A directed
case holds the output with six commands of another flow and a modify of the
evicted flow ahead of the place, and expects the modify to leave before the
evict and doorbells of a third flow taken after the evict to be applied while
it waits.

Some timing references come from the design, and we record them here:

* The order of a doorbell and a command that arrive together is free, so the
  doorbell testbench takes the issue order from the block's issue strobes and
  checks that each stream keeps its own order.
* The run state of a slot is changed only while no doorbell of that slot is
  between issue and count, so the reference can evaluate attention at issue.
  The testbench checks that every attention comes in the cycle of the
  DOORBELL_COUNT write of its slot.
* Counter saturation is reached by a hierarchical deposit of 0xFFFFFFFC into
  the counter flops followed by increments, because 2^32 pulses do not fit a
  unit test.
* The clear against an increment, the set against a write-one-to-clear and the
  completion pushed in the cycle of a ``CPL_DATA`` read are placed in the same
  cycle by watching the block's own execute strobes.
