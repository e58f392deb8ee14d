Formal verification
===================

We use SymbiYosys to prove, at small sizes, the properties that simulation
misses most easily: nodes and flows that are lost or duplicated, state written
by an event that was rejected, and progress within a bound. Every unit is
proved on its own, at the formal build sizes (16 flows, 2 paths, 8 fine slots
and 8 coarse slots).

Each unit has three files in ``formal/``:

* a checker module (``atr_<unit>_sva.sv``) that holds the helper registers
  and every property, once as a one-expression immediate assertion for Yosys
  and once as concurrent SVA for Verilator,
* a bind file (``atr_<unit>_bind.sv``) that places the checker inside the
  unit, for the simulation tests,
* a harness (``atr_<unit>_fv.sv``) and a task file (``atr_<unit>.sby``) for
  the proof.

The harness drives reset low in the first cycle only. Registers without a
reset, RAM contents included, start from any value. The units' own assertions
are concurrent properties with ``disable iff``, which Yosys does not read, so
they are not part of these proofs.

Running
-------

``make formal`` runs every task listed in ``FORMAL_TASKS`` and leaves each in
``build/formal/<unit>_<task>``. A task that fails, errors, times out or ends
undecided fails the target, and the target prints the status of every task at
the end. The tasks are independent, so ``make -j2 formal`` runs two at a time.
The rate-path time below is from one such run on a busy eight-core host,
which took about 3 minutes. The wheel times are from a later run of the two
wheel tasks alone (``make -j2 formal-wheel_safety formal-wheel_progress``),
beside other jobs. The event lane times are from a
busier host, as noted below, and the grant lane tasks took up to 27 minutes
each on a host with a load of about 20.

Results
-------

===============  ==============  ==========================  =====================  ===========
Unit             Task            Engine                      Mode and depth         Wall time
===============  ==============  ==========================  =====================  ===========
atr_wheel        safety          abc bmc3                    bounded, 16 steps      63 s
atr_wheel        progress        abc bmc3                    bounded, 20 steps      80 s
atr_ccu          bounds          smtbmc bitwuzla             k-induction, k = 16    93 s
atr_ctx          reject          smtbmc yices                k-induction, k = 4     402 s
atr_ctx          inflight        smtbmc yices                k-induction, k = 2     172 s
===============  ==============  ==========================  =====================  ===========

Every task passes. The two wheel tasks are bounded proofs, and the rate path
and the event lane stages are proved for all depths.

The two event lane times are from a host with a load of about 20 on its eight
cores. There the base case of ``reject`` took 393 s, against an induction step
of 56 s, where it had taken 21 s in all on a quieter host. Both event lane
tasks therefore have a timeout of 900 s rather than 600 s, and ``reject``
keeps its depth of 4. A smaller depth was not tried.

Calendar wheel
--------------

The checker follows every flow slot from the wheel ports. A slot is
outstanding from an accepted insertion until a live pop returns it. A
reschedule is settled in the next cycle, when ``resched_refused_o`` would
show. Four internal signals are read as well: the free list count
(``u_free.ram_count_q``, ``out_count_q`` and ``inflight_q``), ``ins_take``,
``free_node`` and the three free pushes (``free_push``, ``free_push_node``).

=======================  ==================================================================
Property                 Meaning
=======================  ==================================================================
``LivePopTracked_A``     A live pop returns only a slot with an outstanding node.
``LivePopDue_A``         A live pop returns the due of the slot's latest accepted insertion.
``RefusalOfResched_A``   A refusal follows a reschedule, so a first insertion is never refused.
``PoolKept_A``           Free nodes plus nodes held by the wheel equal ``2 x Flows``.
``StaleKept_A``          The wheel never frees more stale nodes than reschedules made.
``AllocFreeNode_A``      An insertion never takes a node that is already in use.
``FreeBusyNode_A``       A free returns only a node that is in use.
``FreeDistinct_A``       The frees of one cycle name distinct nodes.
``Progress_A``           An outstanding slot whose due has come is popped live within the bound.
=======================  ==================================================================

The scheduler side of the contract is assumed in the proof
(``FreshOnFreeSlot``, ``ReschedOnValidSlot`` and ``PopWhenReady``). A first
insertion names a slot with no outstanding node, or the slot of a live pop in
the same cycle. A reschedule names an outstanding slot that is not being
popped live in that cycle. A pop names a ready class. With ``CheckContract``
set, as in the bind file, these are assertions instead and check whoever
drives the wheel.

``now_i`` counts up from an arbitrary start, so the proof covers the wrap of
the 32-bit count. ``ins_due_i`` is free in the safety task.

The init sweep of the free list ends in step 9 and the first insertion can be
accepted in step 11, so the 16 steps of the safety task cover about five
cycles of operation. That is enough for insertions, reschedules, refusals,
ready-list appends, pops and frees to meet, but not for a fine slot to be
claimed with nodes in it, nor for the cascade. Step 16 did not finish in nine
minutes with bmc3, smtbmc with yices or bitwuzla was slower at every step, and
pdr did not converge in 11 minutes, so we stop at 16.

The progress task pops every cycle whenever a class is ready, taking the
classes in turn. It allows at most three insertions, each due between 8 cycles before and
2 cycles after ``now_i``, so every node goes straight to its ready list. The
bound is 4 cycles (2 from acceptance to poppable and 2 from pop to result).
With a bound of 3 the task fails, which shows that the bound is reached within
the depth. Nodes that pass through the fine or coarse wheel are not covered,
because their latency of up to 8 cycles plus the transfer lag needs a depth
of 40 or more.

Rate path
---------

The checker carries the window and rate bounds of every accepted op beside it
for the 12 cycles of ``atr_ccu`` and compares them with the output.

=====================  ===================================================================
Property               Meaning
=====================  ===================================================================
``OutInStep_A``        ``out_valid_o`` follows an accepted op by exactly ``CcuLatency``.
``WindowCeil_A``       For update, epoch and create ops, ``cwnd`` is at most ``wnd_ceil``.
``WindowFloor_A``      For the same ops, ``cwnd`` is at least ``wnd_floor`` when the floor
                       is not above the ceiling.
``FlowRateMax_A``      ``flow_rate`` is at most ``rate_max`` when ``rate_min <= rate_max``.
``FlowRateMin_A``      ``flow_rate`` is at least ``rate_min`` under the same condition.
=====================  ===================================================================

All inputs are free after reset. Modify and destroy ops keep the window they
read and are not checked for it, because publish does not write their window.

Event lane
----------

The event lane is proved stage by stage. ``atr_ctx`` runs an init sweep of 16
cycles and an event takes about 18 more to reach publish, and a run of that
depth over the whole lane with its rate path did not fit our time budget. The
harness drives ``atr_ctx_modify`` and ``atr_ctx_publish`` with free inputs.

===============================  ==========================================================
Property                         Meaning
===============================  ==========================================================
``RejectKeepsRows_A``            A rejected event leaves the merged flow and path rows
                                 unchanged and sets no write and no advance.
``RejectSkipsRatePath_A``        A rejected event leaves modify B with its verdict unchanged,
                                 kind ``CcuNone`` and only the forwarded RTT state.
``CompletedNotPastGranted_A``    After an accepted ACK or NACK, ``C - G`` is not above 0,
                                 given that it was not above 0 before.
``InflightNotNegative_A``        After any accepted op other than a command (ACK, NACK,
                                 congestion notification, probe reply, timeout, probe
                                 request), ``G - C`` of its path is not negative as a
                                 signed 32-bit difference, given that it was not before.
``TimeoutClearsInflight_A``      A timeout leaves ``G - C`` at exactly 0.
``LateAckHoldsCompleted_A``      An accepted ACK or NACK that finds ``G - C`` at 0, as a
                                 timeout leaves it, does not move C.
``RejectWritesNothing_A``        At publish, a rejected event writes no row, no PARAM entry
                                 and raises no attention.
===============================  ==========================================================

``CompletedNotPastGranted_A`` and ``InflightNotNegative_A`` are the step of
an induction over the ops of one path. C starts at 0 after a create, and G only
grows, so G - C stays non-negative. The rows that modify A merges from the
forward sources are free, so the step holds from any state, including the one
a timeout leaves (C = G) and any later ACK on the path. The timer path op is
one of the free ops, with its path state, the GRANTED start time, the profile's
``rto_ns`` and ``probe_ns`` and the LFSR all free. The ``inflight`` task builds
both stages with the path unit (``PathEn`` 1), so timeouts also make paths
suspect and failed, probe requests make them probing and probe replies return
them to active. The ``reject`` task keeps the build without the path unit.
The harness assumes what the lane guarantees around these stages: the forward
selects are one-hot and never point at the op itself, and the
verdict at publish writes nothing when it rejects. The second assumption is
what ``RejectKeepsRows_A`` proves at modify A. The side band that carries the
verdict from modify B to publish, and the GRANTED mirror read, are not part of
the proof.

Simulation
----------

Every property also runs as concurrent SVA in Verilator. The checkers and
their bind files are part of the sources of the wheel tests, the rate-path
tests, the event-lane tests (``ctx_paths8``, ``ctx_paths1``) and the scheduler
tests, which all pass with them. The bind files use names that exist in every build, so the same files serve
the default and the small builds and the top-level tests. The wheel progress
check is off in the bind file (``ProgressBound`` 0) because the unit tests do
not pop in every cycle.

The inflight properties of the event lane ran in ``ctx_paths8`` and
``ctx_paths1``, and both passed. The timer phase of ``ctx_paths8`` (8 paths
with the path unit) sends a timeout followed by a late ACK and an ACK past G,
fails a path by three timeouts, and follows it with a probe request and a
probe reply.

Not covered
-----------

* The grant lane is proved only to the depths given in "Grant lane" below,
  and its progress bounds only in a narrowed environment with one flow.
* The grant latency bound with a failed or probing path (``failover``) is
  proved only for one flow and the first steps after its create, as described
  under "Path failure and probes". The holds of
  class choice and the pop turn are tested only by ``sched_storm`` and
  ``sched_mix``.
* Kept reschedules and the attention turn after owner ops are in the RTL the
  tasks ran on, but the harness never fills the wheel's pool (it would take
  16 accepted reschedules), so no proof reaches a refused reschedule.
* The whole of ``atr_ctx``, as described above. The inflight properties are
  proved on modify A alone, so the GRANTED mirror read, the forward network
  that feeds the merged rows, the timer check that queues path ops and the
  write of C at publish are outside the proof.

Grant lane
----------

The grant lane is proved with ``atr_sched`` and ``atr_wheel`` wired as in
``atr_top``, at 16 flows, 2 paths and 8 fine and 8 coarse slots, with the
path unit's choice and probe grants built in (``PathEn`` 1). Without the path
unit a flow whose path 0 is closed is blocked, which the proofs' check of "any
open path" does not allow. The harness
(``atr_grant_fv.sv``) holds PARAM_FLOW, PARAM_PATH, GRANTED and DOORBELL_COUNT
as behavioural arrays with a one-cycle read. PARAM_FLOW, PARAM_PATH and
DOORBELL_COUNT are write-first, as in ``atr_top``, so a read in the cycle of a
write returns the new word. The scheduler reads DOORBELL_COUNT in S0 and
PARAM_FLOW and PARAM_PATH in S1. The arrays start at zero, which is the state
their writers' init sweeps leave, and ``now_i`` is 0 in the first cycle after
reset, as in the top level. Every input of the harness is masked until both
units have raised ``init_done_o``.

The harness plays the event lane, the doorbell path and the register unit
within the rules of their own documents:

* A command names a flow below 16. A create passes only for a slot with no
  flow and a modify or destroy only for a slot with one, and a command is held
  while it waits.
* A doorbell names an existing flow and moves its count ahead by less than
  2\ :sup:`17` bytes. A create clears the count in the cycle the scheduler
  takes it, and a read in that cycle returns 0.
* The event lane writes the gap, the eligible paths and C and the window of both
  paths of one flow in a cycle. C moves ahead by less than 2\ :sup:`17` and
  never passes the G in GRANTED. Windows are free, and gaps are free below
  2\ :sup:`16` (UQ8.24), which keeps the upper multiplier half at zero.
* Attention follows the writers' rules. Each writer sets it in the cycle of
  its table write, from the run state it looks up through its own run-state
  port in that cycle. The doorbell path sets it for an idle or in-pipeline flow
  and the event lane for a blocked or in-pipeline flow, and for a scheduled
  flow when it chooses to.
* Profiles and class quanta are free and held for the whole run.
* With ``PathHealth`` set, the event lane also publishes ``probing`` and
  ``probe_seq`` of both paths, and eligibility may change after the create.
  A probing path is not eligible. A path becomes probing only by a probe
  request, which moves ``probe_seq`` on by one and sets attention whatever
  the run state. A
  path makes at most ``MaxProbes`` requests in the run, and a slot with no
  flow makes none. A path leaves probing only with a probe reply, which makes
  it eligible when it is one of the flow's ``npaths`` paths. Failure (eligible
  falls) and recovery of a failed path are otherwise free. Without
  ``PathHealth`` both fields stay 0.

The checker (``atr_grant_sva.sv``) follows every slot from the scheduler's
wheel ports. A slot owns a node from the retire that queues its first
insertion. The node is pending until the wheel takes the insertion and
outstanding until a live pop returns it. A reschedule leaves the slot with one
live node whether or not the wheel refuses it. For the flow conditions the
checker keeps a copy of the PACE fields it needs (live, npaths, Gf, G per path
and the integer part of v), taken from the PACE writes at retire.

The checker reads these internal signals of ``atr_sched``: ``u_state.state_q``,
``u_state.attn_q``, ``u_retire.touch_busy_q``, ``u_retire.touch_slot_q``,
``s5_valid_q``, ``s5_q.slot``, ``s5_result_q.insert``, ``pace_we`` and
``pace_wdata``. With ``WheelChecks`` the harness also gives
the wheel's checker the signals listed for it under Calendar wheel.

=========================  ===================================================================
Property                   Meaning
=========================  ===================================================================
``RetireFreshSlotFree_A``  A retire that queues a first insertion names a slot with no
                           pending or outstanding node.
``TakeFromRetire_A``       Every first insertion the wheel takes was queued by a retire.
``LivePopOfNode_A``        A live pop returns a slot that is scheduled and has an
                           outstanding node.
``ScheduledOwned_A``       A scheduled slot has a pending or outstanding node.
``OwnedScheduled_A``       A slot with a node is scheduled or in the pipeline.
``SingleOwner_A``          No slot has a pending and an outstanding node at once.
``WayBack_A``              A live flow with backlog that is idle, or blocked while one of its
                           paths is open, has its attention bit set.
``Progress_A``             A flow with a healthy path is granted data within
                           ``ProgressBound`` cycles.
``ProbeProgress_A``        A flow with no eligible path and a pending probe request has a
                           probe grant taken within ``ProbeBound`` cycles.
=========================  ===================================================================

Path p of a flow is healthy when the flow is live, its backlog ``P - Gf`` is
above 0, p is one of its first ``npaths`` paths, eligible and with ``G - C``
below the window, its v has come (``now - v`` not negative) and
``m_gnt_tready_i`` is high. Each path keeps its own count, which restarts when
the path stops being healthy or a data grant for the flow is taken on
``m_gnt``. The other path may fail, probe and recover while the count runs.
Probe grants do not stop the count.

A probe request is pending while the path is probing and its published
``probe_seq`` differs from the value the checker recorded at the last probe
grant taken on that path (0 at create). The scheduler records the value it
read for the probe, which is never newer than the one published when the probe
is taken, so the checker can miss a pending request but never invents one. The
probe count runs while the flow is live, none of its first ``npaths`` paths is
eligible, a request is pending and ``m_gnt_tready_i`` is high, and restarts
when a probe grant of the flow is taken.

Tasks
~~~~~

The scheduler's init sweep takes 16 cycles, and the first command is accepted
in step 17. Because the inputs are masked until then, the steps before 17 hold
no free choice and abc solves them by propagation alone (about 6 s of the
ownership run). We therefore start every task from reset rather than from a
post-init state, and every depth below counts from reset. A create retires in
step 23 at the earliest, so a depth of ``d`` covers ``d - 23`` cycles of
traffic after the first flow exists.

Every task uses ``abc bmc3``. A pass is bounded to the depth given. The
results below are from the current design: the scheduler split into its
issue, retire and record units, refused reschedules kept and retried (a
refusal restarts the retry wait only after a refused retry, and kept slots
are hidden from the attention scan during the wait), a waiting touch let
before the next owner op, and the path choice in the path unit's
``atr_path_choose``. The tasks ran three at a time on an eight-core host
while a CI run took the other cores (``make formal-grant_<task>``).

===============  =====  ====================================  =========  ======
Task             Depth  Result                                Wall time  Solver
===============  =====  ====================================  =========  ======
``ownership``    31     pass                                  5.2 min    248 s
``wayback``      32     pass                                  5.7 min    243 s
``publish``      32     pass                                  4.0 min    193 s
``doorbell``     34     pass                                  5.0 min    240 s
``progress``     43     pass, bound 16                        13.5 min   473 s
``tight``        34     fails in step 33, as expected         3.2 min    156 s
``failover``     44     pass, bound 19                        23.0 min   822 s
``probe``        42     pass, bound 12                        13.6 min   487 s
``probetight``   36     fails in step 32, as expected         2.8 min    141 s
===============  =====  ====================================  =========  ======

After the kept reschedules got their own retry order and fresh reschedules
were kept while any is kept (commit ``f53f8a4``), the grant tasks were run
again with the depths above, one or two at a time on a host shared with
other builds. The harness still never fills the wheel's pool, so these runs
show that the change breaks no property but reach no kept reschedule.

===============  =====  ====================================  =========  ======
Task             Depth  Result                                Wall time  Solver
===============  =====  ====================================  =========  ======
``ownership``    31     pass                                  4.5 min    186 s
``wayback``      32     pass                                  4.4 min    195 s
``publish``      32     pass                                  3.8 min    216 s
``doorbell``     34     pass                                  3.9 min    246 s
``progress``     43     pass, bound 16                        7.0 min    421 s
``tight``        34     fails in step 33, as expected         3.3 min    182 s
``failover``     44     pass, bound 19                        12.8 min   654 s
``probe``        42     pass, bound 12                        10.5 min   616 s
``probetight``   36     fails in step 32, as expected         2.4 min    169 s
===============  =====  ====================================  =========  ======

``tight`` fails on ``Progress_A`` in step 33 and ``probetight`` on
``ProbeProgress_A`` in step 32, as they did before and for the reasons given
under "Grant latency" and "Path failure and probes". The table below is from
one rerun after the retire clear and the pop turn (see "Cancel rule" and
"Reschedule" in ``doc/sched.rst``), before the touch replaced the reschedule
op, with two to four proofs of ours at a time on an eight-core host with a
load of 12 to 21 from other work. It gives the environments.

===============  ===============================================  =====  =========================  =========  ======
Task             Environment                                      Depth  Result                     Wall time  Solver
===============  ===============================================  =====  =========================  =========  ======
``ownership``    all slots, without ``WayBack_A`` and progress    31     pass                       11.4 min   250 s
``wayback``      slots 0 and 1, every property but progress       32     pass                       9.0 min    101 s
``publish``      slots 0 and 1, creates only                      32     pass                       7.8 min    84 s
``doorbell``     as ``publish``, paths published before create    34     pass                       9.8 min    223 s
``progress``     slot 0, creates only, paths published before     43     pass, bound 16             24.4 min   934 s
                 create, doorbells only where they wake
``tight``        as ``progress`` with a bound of 9                34     fails in step 33           3.8 min    16 s
``failover``     as ``progress`` with path health, one probe      44     pass, bound 19             12.0 min   626 s
                 request per path, publishes after create
``probe``        as ``failover``, probe latency only, three       42     pass, bound 12             27.2 min   1128 s
                 probe requests per path
``probetight``   as ``probe`` with a bound of 8                   36     fails in step 32           5.2 min    20 s
===============  ===============================================  =====  =========================  =========  ======

The rest of each wall time is the model build and, for a failure, the replay
of the trace.

``make formal`` runs every task above. ``tight`` and ``probetight`` are
expected to fail, and sby counts that as success although their status reads
FAIL. ``tight``, ``failover``, ``probe`` and ``probetight`` write their trace
with the Yosys simulator (``vcd_sim``) rather than a replay in smtbmc, which
saves several minutes. The grant tasks above took 109 min of wall time
together, so ``make -j2 formal`` spends about 55 min on them on such a host.
``progress``, ``failover`` and ``probe`` have a timeout of 45 minutes, because
``progress`` and ``probe`` timed out at 15 minutes once on this host, in steps
41 and 39 of their 43 and 42, and ``probe`` then took 27 minutes.

The ``ownership`` task also runs the wheel's own checker (``WheelChecks``), with
the scheduler side of the wheel contract asserted. Depth 32 was not tried.

Failures found and closed
~~~~~~~~~~~~~~~~~~~~~~~~~

``WayBack_A`` first failed in the ``wayback`` task at step 30. The flow was
left live with backlog, idle and with no attention bit, because an op that
found its slot dead cleared an attention bit meant for the flow created next:

#. A create for flow 0 that fails (``CplNoFlow``) is taken in step 17 and
   issues in step 18. A second create for flow 0 passes and is taken in step
   19, and it waits in the scheduler because the slot is in the pipeline.
#. In step 20 a doorbell of 2,048 bytes is written for flow 0. The doorbell
   path sees the slot in the pipeline and sets attention.
#. The failed create finds the flow dead at S4, goes idle and clears the bit,
   which reads clear from step 23.
#. The second create issues in step 24 and retires in step 29 with the flow
   idle.

Expected: flow 0 scheduled or its bit set. Seen: idle from step 30 with
backlog 2,048 and no bit. Command ops no longer clear attention bits at S4,
so the wake stays pending for the attention server, and ``wayback`` now passes
to depth 32 (``make formal-grant_wayback``).

Two further cases failed before the tables were made write-first and PARAM
was read in S1, and both are now closed. An event-lane publish in the cycle a wake issued set no
attention (the run state still read idle) while the wake read the old row and
blocked the flow. A doorbell in the cycle a live pop issued set no attention
(the run state still read scheduled) while the pop read the old count and sent
the flow idle. ``publish`` (depth 32) and ``doorbell`` (depth 34) were their
failing tasks, and both now pass to those depths. The dead-slot case needs a
command that fails, which the environment of these two tasks does not allow.

As a check on the harness we also ran both tasks once with its tables
switched back to read-first. ``doorbell`` then fails in step 33 as before.
``publish`` passes to depth 32, because PARAM is now read in S1, when the run
state already reads in the pipeline and a publish in that cycle sets
attention.

Grant latency
~~~~~~~~~~~~~

The progress environment was narrowed while the lane still had the two
read-first failures, and it keeps away from all three cases: one flow, creates
that pass, paths published before the create and doorbells only where they set
attention. It has not been widened since. ``m_gnt_tready_i`` is held high. A
flow is live from step 24 at the earliest, so a bound of ``b`` can fail no
earlier than step ``24 + b``.

With a bound of 9 the check fails in step 33 (``tight``, depth 34). In that
trace the create retires idle in step 23, and a doorbell in that cycle sets
attention. The wake issues in step 27, once the attention server has found the
bit, and retires with a grant in step 32, so the grant is on ``m_gnt`` in step
33, 9 cycles after the flow became healthy. Bounds of 10, 11, 12 and 13 pass to
depths 35, 36, 37 and 38, each run once (3.4 to 7.6 min, the first three from
copies of the task file), which covers a flow that became healthy in step 24.

Before the retire clear the ``tight`` task had a bound of 13 and failed in step
37. A doorbell in the create's S5 (step 23) left the attention bit set on a
flow the create had inserted, so a reschedule op issued in step 25 and stopped
pops until it retired in step 30. The node popped in step 33, and the flow,
healthy since step 24, had no grant by step 37. The retire clear drops that
set, and with it the reschedule op.

With a bound of 16 the check passes to a depth of 43 (934 s of solver time). A
wait of 16 cycles can first be seen in step 40, so this depth covers only a
flow that became healthy in steps 24 to 26, that is, the first grant of a flow
created as early as possible. Later grants, nodes that pass through the fine or
coarse wheel, contention between flows, backpressure on ``m_gnt``, failing
commands and publishes or doorbells outside the narrowed environment are not
covered.

Path failure and probes
~~~~~~~~~~~~~~~~~~~~~~~

The ``failover`` and ``probe`` tasks add path health (``PathHealth``) to the
``progress`` environment and let the event lane publish after the create. The
gap, C, windows and eligibility of both paths then change while the flow runs,
paths fail and recover, and probe requests arrive whatever the flow's run
state. ``SchedAttn`` stays 0, so the only attention on a scheduled flow comes
from a probe request. ``m_gnt_tready_i`` is held high.

``failover`` checks ``Progress_A`` with at most one probe request per path. A
path becomes probing only through a probe request, as in the event lane. With
a bound of 19 the task passes to depth 44 (``make formal-grant_failover``,
10.9 min, 532 s of solver time, beside one other proof on a host with a load of
about 12). A wait of 19 cycles can first be seen in step 43, so this depth
covers only a flow that became healthy in step 24, the first step at which a
flow can be. A copy of the task file with depth 46 also passed (35.7 min, 1,895
s of solver time, on a host with a load of about 20), which covers a flow that
became healthy in steps 24 to 26. The task keeps depth 44 to hold the time of
``make formal`` down.

A bound of 18 fails in step 42 (depth 43, 8.1 min, run once from a copy of the
task file with the bound and depth changed). Its trace has no reschedule op and follows "Probe grants" of the
specification. Path 1 is healthy from step 24 and path 0 is not eligible:

#. The create retires idle in step 23, and a doorbell and a publish in that
   cycle set attention. The wake issues in step 27.
#. A probe request for path 0 has been published by the wake's S1 read, so the
   wake sends the probe grant (on ``m_gnt`` in step 33) in place of a data
   grant and puts the flow back in its ready list, due at once.
#. The flow pops in step 36, and its data grant is on ``m_gnt`` in step 42,
   18 cycles after the flow became healthy.

A probe request costs the flow one round trip through the wheel, and each
request gives exactly one probe grant. The event lane makes at most one
request per path in a probe interval, so probes delay data by at most one round
trip per request and cannot starve it unless ``probe_ns`` is within a few
round trips.

Before the retire clear (see "Cancel rule" in ``doc/sched.rst``) the task
failed with bounds of 18, 19 and 20. The bound 19 trace, run again on that
design, shows both causes:

#. The create retires in step 23 with attention set by a doorbell in its S4
   (step 22), which inserts the flow at once. A command op did not clear the
   bit, so a reschedule op issued in step 24 and held pops off until it
   retired in step 29.
#. A publish in that retire cycle set the bit again. A pop slipped out in step
   30, before the server found the bit, and issued in step 32. It met the
   probe request for path 1 and sent the probe (on ``m_gnt`` in step 38)
   with the flow back in its ready list.
#. A doorbell and a publish in the pop's retire cycle (step 37) set the bit
   once more, so a reschedule op issued in step 39 and pops stopped again. No
   data grant was taken by step 43.

Now an op that leaves its flow scheduled clears the bit at retire, a command
that inserts the flow included, so the first reschedule op is not started. The
clear wins over a doorbell in the retire cycle, but an event-lane set survives,
because a probe request or a gap fall must reach a flow in the wheel. With the
clear dropping event-lane sets too, the task passed at bound 19 (depths 44 and
46). Once event-lane sets were kept, it failed with bound 19 in step 43: a
publish in the retire cycle of the pop that sent the probe grant started a
reschedule op in step 34, which stopped pops until it retired in step 39, and
the pop turn let the node pop only in step 42.

That reschedule op is gone (see "Touch" in ``doc/sched.rst``). Attention on a
scheduled flow is now a touch that writes nothing and stops no pop, and it
moves the node only when ``v >> 24`` is more than 8 cycles ahead, which a
healthy flow's never is. With event-lane sets kept at retire, ``failover``
passed at bound 19 to depth 44 on the first version of the touch (``make
formal-grant_failover``, 16.4 min, 798 s of solver time, on a host with a load
of about 12), and it is back in ``make formal``. That version inserted a flow
whose decision met a late publish due at once and moved the node of every
touch on a flow far enough ahead. The RTL has changed since in the touch's
issue and cancel conditions, the pop turn and which touches move a node, and
late sets now lead to a touch. On the final RTL ``failover`` passes at bound
19 to depth 44 again (12.0 min, 626 s of solver time, on a host with a load of
about 8). With kept reschedules and the attention turn it passes at bound 19
to depth 44 once more (23.2 min, 1,142 s of solver time, on a host with a load
of about 19 to 30). Depth 46 was not run on any of these designs.

``probe`` checks ``ProbeProgress_A`` alone, with up to three probe requests
per path. With a bound of 12 it passes to depth 42. A bound of 12 can first be
seen in step 36, so the depth covers a flow whose wait began in steps 24 to
29. With a bound of 8 ``probetight`` fails in step 32. The request is
published in step 23, in the create's S5, with the flow idle. Attention is set
at once, the attention server issues the wake in step 28 and the wake reaches
S5 in step 32, so no probe has been taken by then.

Simulation of the grant lane checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``atr_grant_bind.sv`` binds the checker into every ``atr_sched`` with
``CheckTables`` off, because the unit has no view of the published tables. The
ownership properties then run in any test of the scheduler. They were run with
``sched_commands`` and ``sched_mix`` (real wheel, 256 flows) and
``sched_model_mix`` (contract model, 4,096 flows), and all three passed with the
checks bound. The latency checks (``Progress_A`` and ``ProbeProgress_A``) are
table checks, so they are off in simulation. After the path health checks were
added we ran ``sched_probe``, ``sched_paths``, ``sched_commands``,
``sched_mix``, ``sched_model_mix``, ``sched_path8_probe``,
``sched_path8_paths`` and ``sched_path8_mix`` with the checker bound, and all
passed. After the retire clear and the pop turn were added, all 22 scheduler
tests, ``sched_storm`` and ``sched_path8_storm`` among them, passed with it.
