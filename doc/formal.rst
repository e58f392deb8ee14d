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
It takes about 3 minutes on a busy eight-core host, and the times below are
from such a run.

Results
-------

===============  ==============  ==========================  =====================  ===========
Unit             Task            Engine                      Mode and depth         Wall time
===============  ==============  ==========================  =====================  ===========
atr_wheel        safety          abc bmc3                    bounded, 16 steps      70 s
atr_wheel        progress        abc bmc3                    bounded, 20 steps      104 s
atr_ccu          bounds          smtbmc bitwuzla             k-induction, k = 16    93 s
atr_ctx          reject          smtbmc yices                k-induction, k = 4     21 s
===============  ==============  ==========================  =====================  ===========

Every task passes. The two wheel tasks are bounded proofs, and the rate path
and the event lane stages are proved for all depths.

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
``RejectWritesNothing_A``        At publish, a rejected event writes no row, no PARAM entry
                                 and raises no attention.
===============================  ==========================================================

``CompletedNotPastGranted_A`` is the step of an induction over the events of
one path. C starts at 0 after a create, and G only grows, so C - G stays at or
below 0. The harness assumes what the lane guarantees around these stages:
the forward selects are one-hot and never point at the op itself, and the
verdict at publish writes nothing when it rejects. The second assumption is
what ``RejectKeepsRows_A`` proves at modify A. The side band that carries the
verdict from modify B to publish, and the GRANTED mirror read, are not part of
the proof.

Simulation
----------

A unit test takes the checks by adding the checker and its bind file to its
sources, for example::

  wheel_small_random_SRCS := $(WHEEL_SRCS) formal/atr_wheel_sva.sv formal/atr_wheel_bind.sv
  ccu_ops_SRCS := ... formal/atr_ccu_sva.sv formal/atr_ccu_bind.sv
  ctx_paths8_SRCS := ... formal/atr_ccu_sva.sv formal/atr_ccu_bind.sv \
                     formal/atr_ctx_sva.sv formal/atr_ctx_bind.sv

The bind files use names that exist in every build, so the same files serve
the default and the small builds and the top-level tests. The wheel progress
check is off in the bind file (``ProgressBound`` 0) because the unit tests do
not pop in every cycle.

Not covered
-----------

* ``atr_sched`` with ``atr_wheel``. Both units run an init sweep before the
  first command, and the wheel alone reaches only 16 steps, so a proof of
  granted-within-a-bound is out of reach at these sizes. Binding
  ``atr_wheel_sva`` with ``CheckContract`` set into the top-level tests checks
  in simulation that the scheduler never inserts a flow twice, never
  reschedules a flow that has no node and pops only ready classes.
* The whole of ``atr_ctx``, as described above.
