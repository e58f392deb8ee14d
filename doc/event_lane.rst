Event lane
==========

The event lane applies every change to the congestion-control contexts as an op through one
in-order pipeline. Feedback events and command micro-ops are issued at up to one per clock.
Each op reads its flow row from FLOW_CC and its path row from PATH_CC, modifies them in two
modify stages and the rate path, and writes both back once, at publish. Publish also writes
PARAM_FLOW and PARAM_PATH for the grant lane, sets attention and counts the verdict.

The unit is ``atr_ctx`` with ``atr_ctx_ingress`` (skid, decode, stateless checks, residency),
``atr_ctx_issue`` (arbiter, command micro-ops, issue register), ``atr_ctx_track`` (row matches
between ops in flight), ``atr_ctx_read`` (read decision, the banks with their write buffers
and the read merge), ``atr_ctx_wb`` (one write buffer in front of one single-port SRAM),
``atr_ctx_modify`` (both modify stages, with ``atr_sanitize`` and ``atr_rtt``), ``atr_ctx_band``
(rate-path input stage, ``atr_ccu`` for the rate path, and the side band), ``atr_ctx_timer`` (the
timer check beside the rate path) and ``atr_ctx_publish`` (PARAM writes, attention, counters and
the replay count, notifications, commands out). With the path unit, ``atr_path_health`` decides
path health inside modify A and ``atr_path_score`` derives the path scores inside publish. The flow timers are ``atr_rto``,
which feeds timer ops to the arbiter and takes back the results of timer checks. Row layouts, the
op record and the field groups are in ``atr_ctx_pkg``.

Stages
------

Cycle 0 is the ``s_fb`` handshake. A stage takes one cycle unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - Register
     - Work
   * - ingress
     - 0 to 1
     - skid, decode
     - capture the beat with ``time_ns_i[31:0]``, RTT sample, flow range, kind, path range,
       future and stale timestamp
   * - residency
     - 2
     - resident
     - pass-through in this build
   * - issue
     - 3
     - issue
     - arbiter: commands, then feedback, with waiting feedback issued between two commands, and
       timer ops in free slots and one slot in 16, or one in 2 while the timer sweep waits
   * - read
     - 4 to 5
     - read
     - SRAM and GRANTED reads in cycle 4, merge with write buffer and ops in flight and profile
       sample in cycle 5
   * - modify 1
     - 6
     - modify A
     - verdict, sequence map, rate bucket, completed bytes, command checks
   * - modify 2
     - 7
     - modify B
     - RTT filters, ECN fraction, epoch decision (``atr_rtt``)
   * - rate path
     - 8 to 19
     - ``atr_ccu`` and the side band
     - window, reciprocal, rates and gap, ``CcuLatency`` = 12
   * - publish
     - 20
     - none
     - write buffers, PARAM writes, attention, counters, command out

The PARAM write takes place at the end of cycle 20, so the lane meets the 20-cycle budget with
the modify work split into two stages and publish taken in the cycle the rate path delivers
its result. The measured handshake-to-PARAM-write latency is 20 cycles.

After a whole command, a waiting feedback beat takes the next issue slot. A run of modify or
destroy commands therefore leaves a beat waiting at ``s_fb`` for at most one cycle, plus any
cycles the issue register is held.

The rate path can refuse an op for a cycle behind an epoch op on the same path. The stages
from issue to modify B then stall together, and the rate path and side band keep moving.
Rejected events and failed commands never enter the rate path (``in_valid_i`` is low for them)
and travel in the side band only, so ``out_valid_o`` is high exactly for the published ops that
passed.

Timing
------

No stage compares row keys and selects a wide row in the same cycle. ``atr_ctx_track``
compares the slot and path tags of every op in flight one cycle ahead, for both outcomes of
the stall, and registers one-hot selects for the read merge (the publishing op first, else the
youngest), the profile sample and the forwards of modify A and modify B. Each of these is then
a single AND-OR level over 15 positions. The profile is selected by index in the read stage
and registered, so modify A starts from a registered profile. The refresh of the rate-path
input by the publishing op uses a registered match as well.

The flow selects of the read merge and of modify A are registered once per field group: one
copy for the fields common to all paths (the weights included) and one for the fields of each
path of the build. No flop then drives the whole flow row, whose fanout synthesis otherwise
builds as a long buffer chain in front of the sanitize arithmetic. The copies carry a keep
attribute, because synthesis merges equal flops. The selects of modify A and modify B have an
own bit (position 0 and 1), set when no older op holds the row, so the forward needs no
separate test for an empty select.

The profile index of an op is final in the read stage only if no command of its flow is in
modify A at that time. An event or destroy is therefore held at issue for one cycle when a
command of its flow sits in the read register. Create and modify carry their own profile and
are never held, so the micro-ops of a create still issue back to back.

Row layouts
-----------

FLOW_CC and PATH_CC are four banks each. The bank of slot ``s`` is the XOR of all its bit pairs
(``s[1:0] ^ s[3:2] ^ ...``), and the row is ``s >> 2``, which is unique within a bank. The path
row of slot ``s``, path ``p`` is at ``(s >> 2) * Paths + p`` in the same bank. The bank is
computed when an op loads into the issue register and travels with the op.

The fold is there for acknowledgements, which return in grant order. The grant lane serves
flows in groups that share their low slot bits, and with the bank taken from ``slot[1:0]``
these groups fill one bank's write buffer. In the top-level throughput test (4,096 flows)
81% of consecutive acknowledgements fell in one bank and the lane lost 7.5% of its cycles to
held reads. With the fold the same traffic spreads over the banks like random traffic.

.. list-table:: FLOW_CC row (``flow_row_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Set in
   * - ``live``, ``flow``, ``gen``
     - 1, 16, 8
     - modify 1
   * - ``profile``, ``class_id``, ``npaths``
     - 4, 3, 4
     - modify 1
   * - ``weight``, ``eligible``
     - 32, 8
     - modify 1
   * - ``seq_valid``, ``seq_hi``, ``seq_map``
     - 1, 16, 32
     - modify 1
   * - ``tokens``, ``tb_stamp``
     - 8, 32
     - modify 1
   * - ``completed[8]`` (C), ``progress[8]``
     - 256, 256
     - modify 1
   * - ``timeouts[8]``, ``health[8]``, ``probe_seq[8]``
     - 16, 16, 16
     - modify 1
   * - ``gap``
     - 32
     - rate path
   * - ``rate[8]``
     - 256
     - rate path

.. list-table:: PATH_CC row (``path_row_t``)
   :header-rows: 1

   * - Field
     - Bits
     - Set in
   * - ``entropy``
     - 16
     - modify 1
   * - ``rtt`` (``rtt_state_t``)
     - 133
     - modify 2
   * - ``cwnd``, ``inv_srtt``
     - 24, 22
     - rate path
   * - ``window`` (bytes, as published)
     - 32
     - rate path

The flow row keeps the published gap and the path row the published window, because publish
compares the new values with the old ones for attention. The completed bytes and the timer
state of every path sit in the flow row, so a timer check reads one row, and they are flow
fields for forwarding.

The banks and write buffers store the flow row by the build's path count: the common fields
(``flow_common_t``, 189 bits with the eight weights) and one ``flow_path_t`` of 103 bits per
path, 292 bits with one path and 1,013 with eight. The pipeline keeps ``flow_row_t`` as its
record, and the fields of paths at or above ``Paths`` are cleared wherever a row enters a
register (read merge, modify A result, install rows, publish), so they are constant zero and
synthesis removes their flops. These fields stay zero in a build anyway, because every op that
writes path fields names a path below ``npaths``, which is at most ``Paths``. The weights of
all eight paths are kept because PARAM_FLOW publishes the weights of the command as given.

Moving the path timer state into the flow row grew the rows that every op carries, and no
field was removed. The widths that set the flop count are:

.. list-table::
   :header-rows: 1

   * - Record
     - Bits before
     - Bits now
     - Held in
   * - ``flow_row_t``
     - 452
     - 1,013 (292 stored and carried with one path)
     - 15 pipeline positions, read base, 16 flow write-buffer entries
   * - ``path_row_t``
     - 259
     - 227
     - 15 pipeline positions, read base, 16 path write-buffer entries
   * - ``op_t``
     - as before
     - plus 18 (timer kind, NACK ``aux``)
     - every stage
   * - GRANTED read
     - 32
     - 64 per path in the read and both modify stages
     - read, modify A, modify B

So the images alone grew by about 17,000 flops at the eight-path size. Removing fields that
no later stage reads is still open.

Forwarding
----------

Every field is set in exactly one stage, and that stage takes the field from the youngest
older op in flight on the same row that has already passed it. This follows the rules of the
lane pipeline model in ``doc/models.rst``, except that write-buffer space is not claimed at
issue. Instead a read is held while its buffer is full and a buffer drains in every cycle
without a read, so a publish always finds an entry (``NoOverflow_A``). Flow fields match on the slot,
path fields on slot and path. An op carries a full image of both rows from the read stage to
publish, and the image is kept current in three ways:

* The read stage merges, in order of priority, the youngest older op in flight on the row,
  the write-buffer copy taken at issue and the SRAM word.
* Modify 1 and modify 2 forward their own fields from older ops past them (modify B, the
  rate-path input and the side band).
* Every publish refreshes the images of younger ops on its row, except the fields those ops
  have already set. This covers an older op that retires after a younger op's read and
  before the younger op reaches the stage that sets the field, so no separate history of
  retired ops is kept.

Rejected ops, command ops and bubbles in the rate path keep their images and take part in
merging and refreshing like any op, because their rows are current even though they write
nothing. Ops rejected at ingress carry no image and are skipped. The rate-path input fields
``cwnd``, ``inv_srtt`` and ``rate`` are taken from the image at the rate-path input with this
cycle's publish applied, and ``atr_ccu`` forwards from older ops still inside it.

Write buffers and replay
------------------------

Each bank has a four-entry write buffer for FLOW_CC and another for PATH_CC. Publish writes the
op's rows into its bank's buffers. A row already waiting is replaced in place, and an entry
drained in the same cycle counts as free. A buffer drains its oldest entry into the SRAM in
every cycle in which its SRAM is not read.

An op skips the SRAM read of a row when an older op on the row is in flight, when the row waits
in the write buffer, or when the row is published in the issue cycle. Otherwise it reads. An op
that must read a table whose buffer in its bank is full is held in the issue register. A write
buffer can only be full in a cycle without a read of its SRAM, so it drains and never
overflows. A held op is counted once in ``COUNTER[23]`` and keeps its place ahead of all newer
input.

Worst case for one bank: when every op must read its rows (more distinct flows of one bank in
rotation than the pipeline holds ops), each read adds one entry 16 cycles later and each cycle
without a read drains one, so the bank sustains one op every two cycles. A single held op
waits at most until the ops already in flight have published. Flows that repeat within the
pipeline depth skip their reads and run at one op per clock. The testbench measures 128 ops in
230 cycles for 29 flows of one bank, and one op per clock for two and four flows, for 32 flows
that share ``slot[1:0]`` and for one flow alternating over eight paths.

With random flows each bank takes a read in a quarter of the cycles and drains in the other
three quarters, so a buffer is rarely full. A queue model of the lane (one op offered per
clock, 4,096 random flows, write-back 16 cycles after the read) holds an op in 0.04% of cycles with
four entries and 2.9% with two. The same model fed with the acknowledgement order of the
throughput test, which clusters on ``slot[1:0]``, holds 7.5% of cycles with four entries and
``slot[1:0]`` banks, under 0.03% with eight entries, and under 0.03% with four entries and the
folded bank.

Timer ops
---------

``atr_rto`` keeps one timer per flow slot. Every flow has an armed bit and a source bit in
flops and two deadline stores of ``Flows`` words (1R1W): one written by arms from the grant
lane and one by the results of timer checks. The two writers never meet on one port, and an
arm of an armed flow is ignored, so no arm needs a read. A sweep reads both stores at one slot
per cycle and, in the next cycle, queues a check of an armed slot whose deadline has passed
(``t32 - deadline`` not negative) and clears its armed bit. A slot written in the compare cycle
is left to the next sweep. Every slot is therefore compared at least once in ``Flows`` cycles
while the four-entry check queue has room. While it has none the sweep waits. ``atr_rto``
raises ``op_late_o`` one cycle after the sweep stops or a path op starts to wait, because
every check waits behind the path ops. The arbiter then gives timer ops one slot in 2
(``TimerShareLate``) instead of one in 16, which is what bounds the lateness when thousands of
flows fall due together.

Two least values over the valid profiles are kept, each found by a sweep of the profiles at
one per cycle: ``cap`` (least ``rto_ns`` + 1) and ``pcap`` (least of ``rto_ns`` and
``probe_ns``, + 1). A check result re-arms at its next deadline, no later than ``cap`` after
its ``t32``, or ``pcap`` when it found a path due. The path op of that check may fail the path
or make a probe request, and the path's next deadline is then one probe interval after the
path op, which can come before ``cap`` runs out.

Timer ops enter the arbiter with the slot as their flow. A check (``TimerCheck``) reads the flow
row, path row 0 and GRANTED of every path. ``atr_ctx_timer`` computes every path's state from
the modify-B image in one stage and reduces the next deadline over three side-band stages. At
publish the check writes nothing, counts in ``COUNTER[32]``, and returns the armed bit, the due
paths and the next deadline to ``atr_rto``, which queues one path op per due path. A check
issues only while the 16-entry due queue has room for its result, so results are never
refused. Sixteen places cover the checks in flight at one slot in 2. A path
op (``TimerPath``) checks its path again in modify A with the forwarded rows and applies the
timeout or the probe request there. A timeout enters the rate path as an update whose floor
and ceiling are both the clamped floor, which sets the window and recomputes the rates
without a new kind in ``atr_ccu``. A probe request travels in the side band only.

A failed path draws its new entropy from a free-running LFSR in ``atr_path_health``. Notifications
(``note_valid_o``, ``note_o``) leave at publish, one per path failure or recovery, and are never
held.

The unit test ``rto_paths8`` (4,096 flows, eight paths, ``make rto_paths8``, seed 1) runs the
timers and the lane's arbiter with feedback waiting in every cycle. With every path of every
flow in flight and making progress, and flows started over one timeout interval of 1 ms,
timer ops took 1.06% of the issue slots. No check came before its deadline, and the latest
came 4,165 cycles after it (the slack is 8,192). The sweep alone accounts for up to ``Flows``
cycles of that. With all 4,096 flows armed in 4,096 cycles and every path timed out, the
latest check came 74,109 cycles after its deadline and the latest timeout 74,142 cycles after
its own, within ``TimerBound`` (78,336), and feedback kept 52.3% of the slots while timer ops
waited. The same case with a create of eight micro-ops waiting from every 150 cycles (3,525
creates) put the latest check 77,624 cycles and the latest timeout 77,665 cycles after their
deadlines, within the 82,172 cycles that the specification allows at that command rate, and
feedback kept 49.4% of the slots.

Commands
--------

A command from ``atr_csr`` waits until the feedback beats that were already in ingress when it
reached the head of the queue have issued, so it never overtakes an earlier event. A create
issues one micro-op for each path of the build, path 0 first, in consecutive slots. No timer op
or spill op is issued between them, so a timer op that falls due during a create waits up to
``Paths`` - 1 slots more. Modify and destroy issue one op on path 0. BAD_ARG
(opcode 0, flow ID outside the flow space, or a create with a path count outside 1 to
``Paths``) and BAD_PROFILE (inactive profile) are decided at issue. EXISTS and NO_FLOW are
decided in modify 1 against the forwarded flow row. The later micro-ops of a create follow the
verdict of the first. A failed command writes nothing.

Only the last micro-op of a create writes PARAM_FLOW. Every micro-op writes its path's
PARAM_PATH entry. Modify and destroy write PARAM_FLOW only. The last op of each command pushes
``cmd_o`` with its status into a four-entry queue, and a command only starts when the queue
has room for it and for every command still in the pipeline. With ``SpillEn`` the queue has a
fifth entry for an evict's place (below), which the command credit does not count.

The create time ``t32`` is the time of the first micro-op's issue. The profile of an op is
sampled in the read stage, two cycles after issue, because the profile index of an event is a
forwarded flow field.

Publish
-------

.. list-table::
   :header-rows: 1

   * - Output
     - When
   * - ``pf_we_o``
     - accepted event, passed modify or destroy, last micro-op of a passed create
   * - ``pp_we_o[p]``
     - accepted event on path ``p``, every micro-op of a passed create
   * - ``atn_valid_o``
     - a written op when ``rs_state_i`` is RunBlocked or RunPipeline and the op advanced C,
       raised the window, changed eligibility or lowered the gap, or RunScheduled and the gap
       fell below ``old - old / 4``, and every probe request
   * - ``note_valid_o``
     - a timeout that failed its path, an accepted probe reply that recovered one
   * - ``res_valid_o``
     - every timer check, with its armed bit, due paths and next deadline
   * - ``cnt_inc_o``
     - one verdict per published event (cause, accepted, epoch) and one replay per held op

Every verdict is counted at publish, so one event never counts twice and two verdicts never
meet in one cycle.

After reset the lane clears FLOW_CC, PATH_CC, PARAM_FLOW and PARAM_PATH in
``max(Flows, Flows / 4 * Paths)`` cycles and then raises ``init_done_o``. ``s_fb_tready_o`` and
``cmd_ready_o`` are low until then.

Spill ops
---------

With ``SpillEn`` the lane serves the spill unit ``atr_spill``. The checked beat leaves the
ingress from the skid, with the stateless checks made in the same cycle, because the unit's
first lookup stage registers it. It returns from the lookup into the residency stage, and
evicts and installs run as ops in the lane's own op path. ``atr_ctx_spill`` holds the evict and its
record, the install beats, and the micro-op source for the arbiter. Without ``SpillEn`` the
decode stage feeds the residency stage directly and every port below stays idle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``ing_valid_o``, ``ing_ready_i``, ``ing_o``
     - out
     - ``spill_event_t``
     - checked beat with its ``t32``, ``early_reject`` and the stateless cause
   * - ``lane_valid_i``, ``lane_ready_o``, ``lane_i``
     - in
     - ``spill_ev_out_t``
     - lane item, taken into the residency register
   * - ``evict_valid_i``, ``evict_ready_o``, ``evict_i``
     - in
     - ``spill_evict_t``
     - occupant ID and write-back entry
   * - ``evict_beat_valid_o``, ``evict_beat_ready_i``, ``evict_beat_o``
     - out
     - ``spill_evict_beat_t``
     - beats 0 to 15 of the record, in order
   * - ``install_valid_i``, ``install_ready_o``, ``install_i``
     - in
     - ``spill_install_beat_t``
     - beats 0 to 15 of a fetched record, ``last`` on beat 15
   * - ``install_done_o``
     - out
     - ``logic``
     - the last install micro-op publishes, for the grant lane's install
   * - ``grant_installed_i``
     - in
     - ``logic``
     - the grant lane's install has retired, which ends the slot fence
   * - ``cmd_evict_o``
     - out
     - ``logic``
     - beside ``cmd_o``: the entry is an evict's place, not a command

``lane_ready_o`` is high when the residency register is empty or its op issues in the cycle,
and after the init sweep. ``evict_ready_o`` is low from an evict's handshake until its beat 15
has left, so one evict is in the lane at a time. ``install_ready_o`` is low from the handshake
of beat 15 until the last install micro-op has left the read stage, and while the slot fence
below is up. None of the readies
depends on its valid, so the top can AND them with the other lanes'.

The residency stage rebuilds the op from the item with the decode function of stage 2
(``fb_decode``), so the RTT sample is taken again from the item's ``t32``. The item's
``early_reject`` and cause are kept rather than checked again, because a write of ``MAX_RTT``
since the beat's decode could change the stale check. In both builds an op with a stateless
reject carries no RTT sample (``sample_valid`` clear). No stage reads the sample of a
rejected op, since the filters and the telemetry tap take accepted events only. The decode register is left out in this build, so an event that hits in the
lookup takes one cycle less than the lookup's stages on top of the lane's own latency. The stale check follows a
write of ``MAX_RTT`` while a beat waits at ``ing_o``, and the beat itself is held. ``EvNew`` and ``EvReplay`` are events as before, and a replay counts in
``COUNTER[23]`` when the lane takes it. ``EvAbsent`` and ``EvFailed`` become ingress rejects
with cause 5 and 11, unless ``early_reject`` is set, in which case the stateless cause stands.
Held ops and replays both count in ``COUNTER[23]``. When they meet in one cycle, a small count
carries the second one to the next cycle without a count. A command waits for the items
already taken into the residency register. The beats before its push are in that register or
behind the lane by then, because the command queue holds a command until the spill unit has
looked up every such beat, and the unit answers a command only with its outputs empty.

Op order
~~~~~~~~

Spill micro-ops go first at the arbiter, but never between the micro-ops of a create. Both
kinds issue one micro-op per path of the build, path 0 first, back to back.

* An evict is held until the item that was in the residency register at its handshake, or
  that entered it in that cycle, has issued. Every earlier op of the slot is then ahead of it,
  and the micro-ops read and forward the rows like any op. Modify 1 clears ``live`` in the flow
  row, and each micro-op writes the flow row at publish and nothing else. Publish copies the
  flow row of micro-op 0 (with ``live`` set) and the path row of every micro-op into the record
  at bits 1140:128 and 1341 + 227p, and the beats then leave at one per handshake. ``work`` is
  set on beat 15 when a path of the build is probing.
* The last evict micro-op also pushes the evict's place into the command queue, an entry with
  ``cmd_evict_o`` set and the evicted flow ID in ``cmd_o.cmd.flow``. The doorbell path took the
  evict from the spill unit in the same cycle as this lane and issues it only when the place
  heads its command input, so every command that this lane published before the evict reaches
  the doorbell path and the grant lane ahead of it. The doorbell path holds one evict at a time
  and drops the place when the evict issues, so at most one place is queued.
* A create into the slot of the evict in the lane waits at the command input until the
  evict's first beat has left. Beats leave only beside the grant lane's, which it sends once its
  own evict op has retired, so no decision of the evicted flow can read the PARAM entries of
  the create. Feedback keeps issuing meanwhile.
* An install collects the 16 beats first. An evict still waiting to issue goes ahead of it.
  Micro-op 0 then waits in the issue register until no op of its slot is in flight from read
  to publish. The micro-ops take the record's rows as their base in the issue cycle and read
  no SRAM, and the modify stages change nothing. Because only install micro-ops of the same
  record are in flight on the slot, whatever is forwarded into them is the same record, and
  every later op of the slot reads or forwards the restored rows. Each micro-op writes its flow
  row and path row as plain writes and its PARAM_PATH entry, and the last one writes
  PARAM_FLOW. The rows bypass the rate path, so the published gap, rates,
  window and scores are those of the record. No attention is raised, because the grant lane's
  install sets it.
* The issue of the last install micro-op raises a slot fence, which ``grant_installed_i``
  lowers. While it is up, an op of the slot that is not a spill micro-op waits in the issue
  register and holds every op behind it. The grant lane writes GRANTED only after the
  publish of that micro-op (``install_done_o``), and parked replays and a timer check that the
  re-arm below makes due at once both read GRANTED.

Timers
~~~~~~

The results of both ops go to ``atr_rto`` on the timer result port. ``res_o.armed`` is a
``timer_arm_e``, whose bit 1 marks a result that no check holds a place for. The last evict
micro-op returns ``ResCancel``, which clears the slot's armed bit. The last install micro-op
runs the timer check on the restored flow row, with the GRANTED entries taken from the
record, at its issue time. It returns ``ResRearm`` with the next deadline when a path is
pending, and ``ResCancel`` otherwise. A path that is already due gets a deadline of 0 ns from
the check time, so the sweep queues a normal check for it and the due queue is never asked
for room it did not reserve.

The unit test ``ctx_spill`` (``make ctx_spill``) runs the latency probe and the random phase
of ``ctx_paths8`` through the ingress split and a stand-in of the spill unit, and then the
spill cases. Three flows take events while one of them is evicted behind its own events
still in flight. Its events are parked, it is installed into its slot, and the parked events
replay. Another flow is evicted, a new flow is created in the emptied slot and evicted in
turn, and the first flow is installed back at once, so that its first micro-op meets the
evict's micro-ops in flight. Every evicted record is compared field by field
with the reference model, every later PARAM write and counter with the model that never
evicted, and the timer results with the bench's timer rules. Absent and failed IDs are
rejected with cause 5 and 11 and a stateless cause before them wins. ``COUNTER[23]`` must
rise by the held ops plus the replays. A modify of a flow whose output waits on ``cmd_o``
when the flow's evict arrives must leave ahead of the evict's place, and in every test the
commands and places leave ``cmd_o`` in the order the lane issued their last micro-ops. A
create into the slot of an evict whose beats are held must not issue until the first beat has
left.

Verification
------------

The unit test (``dv/unit/ctx``) runs the real ``atr_rtt`` and ``atr_ccu`` in two builds, eight
paths and one path with 128 flows. Every PARAM write, attention bit, counter total and command
status is compared with the reference model (``atr_model`` in ``dv/model/atr_model_pkg.sv``).
The bench adds what the model leaves to the lane: one PARAM write per op, the create micro-ops
(with the gap over the paths created so far and the create window on rows at or above the path
count) and the attention rule. A destroy is expected to publish the gap of no eligible path,
which the rate path computes and the model does not. A monitor on the rate-path input checks
that every held ``cwnd``, ``inv_srtt`` and rate row equals the row left by the ops that have
already left the rate path, and that no bubble enters it.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``ctx_paths8``, ``ctx_paths1``
     - latency probe, one flow over every path, bank-0 streams of 2, 4 and 29 flows, a stream
       of 32 flows with ``slot[1:0] = 0``, two
       events of one path at 0 to 15 idle cycles (E1), paths 0-1 and 1-0-1 back to back (E2),
       an epoch op followed by its own path and another path (E3), every reject cause except
       spill failure, a duplicate between two accepted events at 0 to 20 idle cycles, the
       window refresh case, commands of every status among events, reset with events in
       flight, and 20,000 random events with completions backpressured
   * - ``ctx_standin``
     - the previous bench with a counting stand-in for the rate path, eight paths
   * - ``ctx_spill``
     - the latency probe and the random phase through the ingress split, then the spill cases
       of "Spill ops", eight paths
   * - ``rto_paths8``, ``rto_paths1``
     - ``atr_rto`` and the lane's arbiter (``atr_ctx_issue``) with a stand-in for the rest of
       the lane: sparse and dense arms, a reset with timers armed, every path of 4,096 flows in
       flight (``rto_paths8``), every flow falling due at once with every path timed out under
       full feedback load, each check and timeout held to ``TimerBound``, and failed paths
       probed with ``probe_ns`` below and above ``rto_ns``

``ctx_paths8`` runs with the path unit and ``ctx_paths1`` without it. Both add timer cases,
whose expected values come from the bench's own timer rules applied to the model's rows: a
path quiet since its create and granted 4 KB at 1,995 us, checked at 2,000 us (not due) and
acknowledged at 2,010 us, a timeout followed by a late ACK and one past G, three timeouts in a
row (with the path unit the third fails the path, and the probe request is checked one ns
before and at its deadline), a probe reply, a congestion notification, a NACK and a timeout of
one flow issued together, and a timeout op inside a stream of events of its flow followed by a
second timer op that must get its slot within 16 cycles. NACKs carry lost bytes in the random
phase, and the bench checks ``COUNTER[30]`` and ``COUNTER[33]`` by their byte totals. With the
path unit the bench computes the path scores of every PARAM_FLOW write. The bench applies timer
ops, and in the cases where they meet events, the events as well, to the model in the order the
issue register takes them.

The window refresh case sends an epoch ACK that raises the window and, 0 to 14 cycles later
on the same path, a probe reply without a sample, on a flow whose run state is blocked. The
second op changes nothing, so it must not raise attention. Without the side band's refresh of
the window this case fails in both builds. The refresh of ``cwnd`` and ``inv_srtt`` in the side
band can be removed without a failure because ``atr_ccu`` forwards those fields from its
history, but it is kept so that the images do not depend on the history depth.

The model's E4 pattern is covered by the stream of 29 flows of bank 0, which fills a buffer
and holds an op. Bank 0 is chosen with the folded bank of the RTL, leaving out the slots below
16 that the directed cases use. Each stream reports the cycles in which ``s_fb_tready`` was low
while a beat was offered, and the lost issue cycles by cause (write buffer, rate path, command
order, command slot). A cycle is lost when a feedback op waits at the issue input and is not
taken. The reset test asserts ``rst_ni`` for three cycles with events in flight,
checks that the init sweep clears every PARAM row and that no flow exists afterwards, and then
runs traffic on new flows.

Not covered in ``ctx_paths8`` and ``ctx_paths1``: spill failure (cause 11, in ``ctx_spill``),
concurrent events and commands of the same flow (their
order is free and the bench cannot predict it), and synthesis timing of the restructured
stages.
