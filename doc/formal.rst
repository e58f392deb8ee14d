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

``make formal`` runs every task in ``FORMAL_TASKS`` and leaves each in
``build/formal/<unit>_<task>``. ``scripts/formal_check.py`` then judges each
task from the status and log that SymbiYosys leaves there:

* a proof passes only with the status PASS,
* ``grant_tight`` and ``grant_probetight`` show that a latency bound is
  reached within the depth. Each passes only when it fails on the assertion
  and in the step given for it in the Makefile (``FORMAL_FAILS_<task>``).
  Any other outcome, a pass included, fails it,
* a task that errors, times out, ends undecided or leaves no status or log
  fails.

Every task file sets a timeout. The target fails when any task fails, and it
ends with one line per task giving its result, mode, depth and wall time.
``make formal-<unit>_<task>`` runs one task alone. CI runs ``make -j4
formal`` beside the tests.

Results
-------

The sizes are those of the formal build (16 flows, 2 paths, 8 fine and 8
coarse slots) wherever the unit has them. The rate path has no flow or slot
count and the event lane stages no slot count, so those tasks give only the
sizes they have. Several grant lane environments name fewer of the 16 slots
in their commands and writes (``UsedSlots``), as listed under "Tasks" below.

====================  ==================  ================  =======  ==========================  =========
Task                  Sizes               Mode and depth    Timeout  Result                      Wall time
====================  ==================  ================  =======  ==========================  =========
``wheel_safety``      16 flows, 8 + 8     bounded, 16       900 s    pass                        188 s
                      slots
``wheel_progress``    16 flows, 8 + 8     bounded, 20       900 s    pass, bound 4               234 s
                      slots
``ccu_bounds``        2 paths             k-induction, 16   900 s    pass                        577 s
``ctx_reject``        16 flows, 2 paths   unbounded, pdr    600 s    pass                        100 s
``ctx_inflight``      16 flows, 2 paths   unbounded, pdr    600 s    pass                        171 s
``grant_ownership``   16 flows, 2 paths,  bounded, 31       900 s    pass                        566 s
                      8 + 8 slots
``grant_wayback``     as above            bounded, 32       900 s    pass                        516 s
``grant_publish``     as above            bounded, 32       900 s    pass                        499 s
``grant_doorbell``    as above            bounded, 34       900 s    pass                        447 s
``grant_progress``    as above            bounded, 43       2,700 s  pass, bound 16              659 s
``grant_tight``       as above            bounded, 34       900 s    fails in step 33, expected  250 s
``grant_failover``    as above            bounded, 44       2,700 s  pass, bound 19              1,006 s
``grant_probe``       as above            bounded, 42       2,700 s  pass, bound 12              542 s
``grant_probetight``  as above            bounded, 36       900 s    fails in step 32, expected  215 s
====================  ==================  ================  =======  ==========================  =========

Every figure is from one ``make -j4 formal`` (1,785 s in all) on an
eight-core host with a load of 15 to 26 from other builds, which slowed every
task. ``scripts/formal_check.py`` judged ``tight`` and ``probetight`` in that
run, each failing on its named assertion in its named step.

``ctx_inflight`` passed in 172 s with smtbmc and yices in an earlier run,
before ``RejectCountsCause_A`` was added and ``RejectKeepsRows_A`` widened to
path failure and recovery. With them it timed out at 600 s in that ``make
-j4``. It now uses ``abc pdr`` too and ran alone after ``ctx_reject``.

Run alone, ``make formal-grant_progress`` took 693 s (552 s in the solver)
before the harness held its profiles in flops and 441 s (282 s) after, both
on a host with a load of about 20. ``make formal-grant_failover`` took 1,231 s
before and 1,394 s after (1,040 s in the solver, 790 s of processor time), at
loads of about 16 and 20 to 24, so any gain there is hidden by the load.
``failover`` (1,006 s), which starts twelfth of the 14 tasks, still holds
``make -j4 formal`` near half an hour, far beyond the few minutes a task
should take.

Simulation
----------

Every property is also written as concurrent SVA and bound into the unit's
simulation tests, where Verilator runs it with ``--assert``.

=========================  ============================================================
Checker                    Tests that run it
=========================  ============================================================
``atr_wheel_sva``          the wheel tests (``atr_wheel_bind.sv``), ``Progress_A`` only in
                           ``wheel_small_progress``
``atr_ccu_sva``            ``ccu_ops``, ``ccu_fwd``, ``ccu_fwd_p1``, ``ccu_fwd_p3``,
                           ``ccu_rate``, ``ctx_paths8``, ``ctx_paths1``, ``ctx_spill``
                           (``atr_ccu_bind.sv``)
``atr_ctx_modify_sva``,    ``ctx_paths8``, ``ctx_paths1``, ``ctx_spill``
``atr_ctx_publish_sva``    (``atr_ctx_bind.sv``)
``atr_grant_sva``          every scheduler test (``atr_grant_bind.sv``), ``Progress_A`` and
                           ``ProbeProgress_A`` only in the latency tests below
=========================  ============================================================

The timer phase of ``ctx_paths8`` (8 paths with the path unit) sends a
timeout followed by a late ACK and an ACK past G, fails a path by three
timeouts, and follows it with a probe request and a probe reply, so the
inflight properties meet every kind of path op there.

Latency checks in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler testbench keeps packed copies of the published tables it
writes (doorbell counts, eligibility, C, windows and probe fields), and
``atr_grant_bind.sv`` binds the checker into the testbench with them, so
``WayBack_A`` runs in every scheduler test but ``sched_rate`` and
``sched_path8_rate``. Its proof (``wayback``) allows any command, publish and
doorbell that follows the writers' attention rules, and so does the testbench.

The table checks pass over every flow in every cycle. ``sched_mix`` (256
flows) took 5.6 s with them against 2.9 s without, both binaries run side by
side on a loaded host. The two rate tests run for millions of cycles, and
neither finished within its 900 s limit with the checks, on a host with a load
of about 25, so both are built without them (``TABLE_CHECKS`` 0), which leaves
the ownership properties.

The latency bounds hold only under the assumptions of their proofs, so each is
compiled into its own image (``PROGRESS_BOUND``, ``PROBE_BOUND``) whose tests
meet them in every cycle. The images have the proofs' sizes (16 flows, 2
paths with the path unit, 8 fine and 8 coarse slots). Each test runs flow 0
alone, with one create that passes, ``m_gnt_tready_i`` high from reset,
doorbells written only while the flow is idle, attention on a scheduled flow
only from a probe request, and the real wheel. The wheel takes every
reschedule while fewer than 16 stale nodes are held, and these tests make at
most one reschedule per probe request, so nothing is refused. ``bound`` publishes
nothing after the create. ``bound_probe`` and ``bound_blocked`` add one probe
request per path, and a reply that makes the path eligible again. Unlike the
proofs, the tests go on for hundreds or thousands of grants, so later grants,
nodes in the fine and coarse wheel and pacing at 1 to 800 Gb/s are reached.

=============================  ===========================  ==================  =====================================
Test                           Scenario                     Bounds              Result
=============================  ===========================  ==================  =====================================
``sched_progress_fine``        ``bound``, 800 Gb/s          grant 16            fails, see below
``sched_failover_fine``        ``bound``, 800 Gb/s          grant 19, probe 12  pass, longest grant wait 16
``sched_failover_coarse``      ``bound``, 100 Gb/s          grant 19, probe 12  pass, longest grant wait 16
``sched_failover_slow``        ``bound``, 1 Gb/s            grant 19, probe 12  pass, longest grant wait 16
``sched_failover_probe``       ``bound_probe``              grant 19, probe 12  fails, see below
``sched_failover_blocked``     ``bound_blocked``            grant 19, probe 12  pass, longest waits 16 and 9
``sched_probe_bound_blocked``  ``bound_blocked``            probe 12            pass, longest probe wait 9
=============================  ===========================  ==================  =====================================

The wheel's ``Progress_A`` (bound 4) runs in ``wheel_small_progress`` (16
flows, 8 + 8 slots), which sets ``ATR_WHEEL_PROGRESS`` for ``atr_wheel_bind.sv``.
Each of its 2,000 rounds starts from a reset, makes at most three insertions
due from 4 cycles before ``now_i`` to 2 after it, and pops a ready class in
every cycle, taking the classes in turn. About a quarter of the insertions are
reschedules of the node inserted just before. The longest wait counted was 4
cycles, at the bound, and the test passes. Every test reports the longest
wait its checks counted.

Two latency tests fail, and both stay in the suite as known failures:

* ``sched_progress_fine``: the progress proof's bound of 16 holds only for the
  first grant, the only one its depth reaches. A later node goes through the
  fine wheel, which releases it up to 8 cycles after its due, and the grant
  follows 8 cycles after the pop. At now 120 flow 0 is inserted due at 128. It
  pops at 136 and its grant is on ``m_gnt`` at 144, a wait of 16. The
  specification's data-grant bound (19 cycles) is met, and the three
  ``sched_failover`` data tests pass with that bound.
* ``sched_failover_probe``: a probe request met by the pop of a flow that came
  due from the fine wheel costs more than the data-grant bound allows. Flow 0
  is inserted at now 1048 due at 1056, and the request for path 0 is written
  while it waits (its touch at 1052 leaves the node, 4 cycles ahead). The
  flow pops at 1064, and the pop sends the probe grant (on ``m_gnt`` at 1072)
  and puts the flow back due at once. It pops again at 1073, and at 1075 the
  flow has waited 19 cycles since 1056 with its data grant still in the
  pipeline. Expected: the data grant within 19 cycles, one probe grant allowed
  first ("Data-grant bound" in the specification). Seen: 19 cycles reached
  with the data grant on ``m_gnt`` at about 1081. The failover proof's depth reaches only a
  flow that became healthy in step 24, whose node is due at once, so it never
  meets the fine wheel's release lag.

To show that the bound checkers are evaluated, ``scripts/sva_faults.py``
applies each deliberate test bug of ``dv/sva/faults.tsv`` to a copy of the
tree and runs the named test, which must stop on the named assertion.

====  ===============================  ==========================================  =============================  ===============================
Row   Line                             Fault                                       Test                           Stops on
====  ===============================  ==========================================  =============================  ===============================
S01   ``atr_wheel_free.sv:137``        ``out_count_q`` drops the fetched node      ``wheel_small_directed``       ``PoolKept_A``
S02   ``atr_ccu.sv:187``               ``rate_max`` one above the profile's        ``ccu_ops``                    ``FlowRateMax_A``
S03   ``atr_ccu.sv:183``               ``wnd_ceil`` one above the profile's        ``ccu_ops``                    ``WindowCeil_A``
S04   ``atr_ctx_modify.sv:285``        a rejected event writes its flow row        ``ctx_paths8``                 ``RejectKeepsRows_A``
S05   ``atr_ctx_publish.sv:246``       a reject counts as an accepted event        ``ctx_paths8``                 ``RejectCountsCause_A``
S06   ``atr_ctx_modify.sv:193``        a timeout sets C one past G                 ``ctx_paths8``                 ``InflightNotNegative_A``
S07   ``atr_sched_decide.sv:446``      a grant leaves the flow scheduled with no   ``sched_commands``             ``ScheduledOwned_A``
                                       node
S08   ``atr_sched_state.sv:99``        a doorbell sets no attention                ``sched_commands``             ``WayBack_A``
S09   ``atr_sched_retire.sv:182``      a node is inserted 24 cycles past its due   ``sched_failover_fine``        ``Progress_A`` of the grant lane
S10   ``atr_sched_decide.sv:364``      no probe is ever chosen                     ``sched_probe_bound_blocked``  ``ProbeProgress_A``
S11   ``atr_wheel.sv:142``             no insertion goes to a ready list at once   ``wheel_small_progress``       ``Progress_A`` of the wheel
====  ===============================  ==========================================  =============================  ===============================

Each row was run once with ``make sva-faults`` (``scripts/sva_faults.py``)
and every test stopped on its named assertion. S06 also breaks
``TimeoutClearsInflight_A`` in the same cycle, but the test stops on the
first failure it reports, which is ``InflightNotNegative_A``.

Rows S08 to S11 were added with the latency checks in simulation and run with
``scripts/sva_faults.py S08 S09 S10 S11``, and S01 and S07 were run again after
the bind files changed. Each of these six stopped on its named assertion. S02
to S06 were not run again, because their tests and checkers did not change.
S07 and S10 were moved to the lines that hold their text after the wake
change of the grant lane and run again with ``scripts/sva_faults.py S07
S10``, and both stopped on their named assertions. S09 names a line of
``atr_sched_retire.sv`` that no longer holds its text, and
``scripts/sva_faults.py S09`` reports it as a line gone.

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
                                 unchanged and sets no write, no advance and no path
                                 failure or recovery.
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
``RejectCountsCause_A``          At publish, a rejected event raises ``COUNTER[cause]`` and
                                 no other counter, and gives no notification, timer result
                                 or command completion. The replay count is left out,
                                 because it runs on its own.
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
them to active. The harness assumes what the lane guarantees around these
stages: the forward selects are one-hot and never point at the op itself, and
the verdict at publish writes nothing and reports no path failure or recovery
when it rejects. The second assumption is what ``RejectKeepsRows_A`` proves at
modify A. The side band that carries the verdict from modify B to publish, and
the GRANTED mirror read, are not part of the proof.

Both tasks check every property above. The ``inflight`` task builds the stages
with the path unit and the forward network. The ``reject`` task builds them without the path unit
and without forwarding (``Forward`` 0), so every op takes its own image.
Because that image is free, the merged rows still take every value the
forward network could give them, and the reject properties, which are stated
on the merged rows, lose nothing. Both tasks are proved with ``abc pdr``,
which converges on every property within three frames, so the proofs hold for
all depths. With smtbmc and yices the same task did not finish: with the forward
network the base case ran past 900 s at depth 4 and past 600 s at depth 2, and
without it the base case at depth 2 was still running after five minutes on a
host with a load of about 12, when it was stopped.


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
* Profiles and class quanta are free and held for the whole run. The harness
  samples them in the reset cycle and keeps them in flops. This gives the same
  runs as a free input assumed equal in every cycle, without thousands of
  equalities in every step (see "Results" for the time saved).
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
checker keeps a copy of the PACE fields it needs (live, npaths, profile, Gf, G
per path and the integer part of v), taken from the PACE writes at retire, and
it reads the profiles the scheduler is given.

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
below the window plus one packet (``W + 2^mtu_log2``, with the effective
``mtu_log2`` of the flow's profile and the sum taken without wrap), its v has come (``now - v`` not negative) and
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

Every task uses ``abc bmc3``, and a pass is bounded to its depth. Their
results are in the table under "Results". The environments are these, all in
the formal build:

===============  ===============================================
Task             Environment
===============  ===============================================
``ownership``    all slots, without ``WayBack_A`` and progress
``wayback``      slots 0 and 1, every property but progress
``publish``      slots 0 and 1, creates only
``doorbell``     as ``publish``, paths published before create
``progress``     slot 0, creates only, paths published before
                 create, doorbells only where they wake, bound 16
``tight``        as ``progress`` with a bound of 9
``failover``     as ``progress`` with path health, one probe
                 request per path, publishes after create,
                 bound 19
``probe``        as ``failover``, probe latency only, three
                 probe requests per path, bound 12
``probetight``   as ``probe`` with a bound of 8
===============  ===============================================

Most of the solver time of the long tasks goes into the ownership and wake
properties rather than the latency bounds. On the model of ``progress``,
``Progress_A`` alone (cut out with ``&cone`` in ABC) was decided to depth 43
in 15 s, while all nine properties together took 282 s. At depth 37,
``WayBack_A`` alone took 23 s and each ownership property 10 to 14 s, against
35 s for all of them at once, so splitting a task by property would cost more
solver time in all than it saves in its longest part. CaDiCaL and Glucose in
``bmc3`` (95 s and 57 s at depth 37), ``&dc2`` or ``&fraig`` before it, and an
assumption that every property held in the earlier steps were each no faster
than plain ``bmc3``, so the tasks keep it. These figures are from
``yosys-abc`` runs on ``model/design_aiger.aig`` of
``make formal-grant_progress``, on a host with a load of about 25.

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
``ProbeProgress_A`` in step 32, for the reasons given under "Grant latency"
and "Path failure and probes". ``tight``, ``failover``, ``probe`` and
``probetight`` write their trace with the Yosys simulator (``vcd_sim``)
rather than a replay in smtbmc, which saves several minutes. ``progress``,
``failover`` and ``probe`` have a timeout of 45 minutes, because ``progress``
and ``probe`` once timed out at 15 minutes on a host with a load of about 20,
in steps 41 and 39 of their 43 and 42.

The ``ownership`` task also runs the wheel's own checker (``WheelChecks``), with
the scheduler side of the wheel contract asserted. Depth 32 was not tried.

After the retry went ahead of the attention scan and fresh reschedules were
kept only after a refusal, ``ownership``, ``progress``, ``probe``,
``failover`` and ``tight`` were run again, one at a time. The harness still
reaches no kept reschedule, so these runs show only that the change breaks no
property. ``wayback``, ``publish``, ``doorbell`` and ``probetight`` were not
repeated.

===============  =====  ====================================  ======
Task             Depth  Result                                Solver
===============  =====  ====================================  ======
``ownership``    31     pass                                  282 s
``progress``     43     pass, bound 16                        474 s
``probe``        42     pass, bound 12                        561 s
``failover``     44     pass, bound 19                        848 s
``tight``        34     fails in step 33, as expected         157 s
===============  =====  ====================================  ======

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

``atr_grant_bind.sv`` first bound the checker into every ``atr_sched`` with
``CheckTables`` off, because the unit has no view of the published tables, and
the ownership properties ran in every test of the scheduler. It now binds the
checker into the scheduler testbench with the testbench's copies of the tables
(see "Latency checks in simulation"). The ownership properties were run with
``sched_commands`` and ``sched_mix`` (real wheel, 256 flows) and
``sched_model_mix`` (contract model, 4,096 flows), and all three passed with the
checks bound. The latency checks (``Progress_A`` and ``ProbeProgress_A``) are
table checks, so they are off in simulation. After the path health checks were
added we ran ``sched_probe``, ``sched_paths``, ``sched_commands``,
``sched_mix``, ``sched_model_mix``, ``sched_path8_probe``,
``sched_path8_paths`` and ``sched_path8_mix`` with the checker bound, and all
passed. After the retire clear and the pop turn were added, all 22 scheduler
tests, ``sched_storm`` and ``sched_path8_storm`` among them, passed with it.
