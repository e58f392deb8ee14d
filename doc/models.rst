Lane pipeline models
====================

We check the two lane pipelines cycle by cycle with Murphi (Rumur) before the
RTL is written. ``model/event_lane.m`` covers the event lane's context
pipeline, and ``model/grant_lane.m`` covers the grant lane's run state and
attention bitmap. Each model has a block of design choices (boolean constants).
The checked configuration sets all of them, and the rules below are what the
RTL must do to match it. Clearing one choice gives a plain reading of the plan,
and every such reading fails with the counterexample given in the directed
tests at the end.

Running
-------

``make model`` calls ``model/run.sh``. It generates each verifier with
``rumur``, compiles it with ``gcc -O2 -mcx16 -lpthread`` under
``build/model/``, and runs it. It then builds one mutant per design choice and
requires that mutant to fail with the expected message, so every check is shown
to be able to fail. The script exits non-zero if a model reports an error or a
deadlock, if a mutant passes, or if a tool is missing. It is not run in CI.

Deadlock detection is Rumur's default (stuttering): a state in which no rule
changes anything is an error. Each model has a "next run" rule that restarts
from reset once a run has finished cleanly, so only a stuck state counts.

Results
-------

Figures are from one run of ``model/run.sh`` on a shared 8-core host under a
load average of about 15, so times will be shorter on an idle host. The whole
script took 4 min 47 s, most of it compiling the event-lane verifiers.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time
   * - ``event_lane``
     - no error
     - 1,470,680
     - 2,591,564
     - 171 s
   * - ``grant_lane``
     - no error
     - 123,603
     - 492,209
     - 6 s
   * - 12 mutants
     - each fails with its expected message
     -
     -
     - 3 s or less each

Event lane model
----------------

Size and stages
~~~~~~~~~~~~~~~

Three flows are modelled, with flows 0 and 1 in bank 0 and flow 2 in bank 1.
Each flow has two paths, and a run carries four ops whose flow, path and epoch
flag are chosen freely, as is the cycle each one arrives in. The pipeline is
shortened and keeps the plan's structure:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work in the model
   * - 0 issue
     - dependency checks, write-buffer claim, epoch stall
   * - 1 read
     - SRAM read of the flow row and the op's path row, or a skip, and the merge
   * - 2 modify
     - flow counter +1, path counter +1, early use of the window
   * - 3
     - carries the op
   * - 4 late
     - flow rate +1 (every op), window +1 (epoch ops only)
   * - 5 publish
     - write-back of both rows into the bank's write buffers

FLOW_CC and PATH_CC are separate single-port macros in each bank, so each has
its own two-entry write buffer, and each buffer drains one entry per cycle when
its own macro is not read in that cycle. The entry that drains is chosen freely,
so any drain order is covered (flow 2's flow buffer only ever holds one row,
so it needs no choice).

What it checks
~~~~~~~~~~~~~~

* Every op asserts, at the stage that modifies a field, that it sees exactly the
  value left by the previous op on that row. Ghost counters of ops per flow row,
  per path row and of epoch ops per path row give the expected value.
* When a run has finished, every row (in its write buffer or in SRAM) holds
  exactly the number of ops, so no update is lost or applied twice.
* A publish never finds its write buffer full, and a row never waits in a buffer
  twice.
* No deadlock, so the pipeline always drains.

Per-flow order is covered by the first check, since an op out of order sees the
wrong count.

What it leaves out
~~~~~~~~~~~~~~~~~~

* The two-cycle read is one cycle, and the rate path is two stages instead of up
  to twelve. The counterexamples depend on the distances between stages, and the
  directed tests sweep the spacing over the real depth.
* At two entries, a write-buffer overflow needs at least five ops, so the claim
  rule is only shown necessary with one entry. The checked model has two
  entries and four ops.
* Timer ops, commands, replays of parked events and profile sampling are not
  modelled. Sanitize rejects are not modelled either, so every op updates its
  rows.
* Nothing here covers the throughput figures, for example one op per two cycles
  for two flows of one bank.
* A liveness property ("the pipeline drains from every state") ran at three ops
  per run in 39 s but did not finish at four, so the shipped model relies on
  deadlock detection. The only place the model can wait is the issue stage, and
  a wait that never ends is a stuttering deadlock.

Rules for the RTL
~~~~~~~~~~~~~~~~~

* Path fields match on flow and path, in forwarding, in the read skip and in
  the write-buffer lookup. Flow fields match on flow.
* The read stage takes each row from the youngest older op in flight on that
  row, else from the write buffer, else from SRAM, and skips the SRAM read in the
  first two cases. An op in flight counts from the read stage through publish,
  including the op publishing in that cycle.
* At a field's own stage, the value comes from the youngest older op in flight
  on the row, else from the value the op carries.
* A publish also writes its row into every younger op in flight on that row,
  for the fields that op has not yet reached. Without this, an op that read
  while an older op on its row was between modify and its late stage, and that
  reaches its late stage after the older op has left, builds on a stale value.
  Forwarding from the write buffer at the late stage is not enough, because the
  entry may have drained by then.
* An early use of a late field (the window in the modify stage) takes it from
  the youngest older op on the row that has passed the late stage, else from the
  value the op carries. Younger ops that have not yet reached the late stage are
  skipped, because their copy may be stale.
* An op waits at issue while an older epoch op on the same path row would not
  yet have passed its late stage by the time the waiting op reaches modify. In
  the model that is an epoch op in stages 1 or 2. Everything behind the waiting
  op waits too.
* Write-buffer space is decided at issue. An op issues only if the rows owed to
  its bank's buffer (rows waiting in it, plus rows of ops between read and
  publish, plus its own row) number at most the buffer's entries. Counting
  distinct rows lets one flow issue every cycle. Issue is in order, so a held op
  holds every younger op, of its own flow and of other flows, and never needs
  to be replayed after it has forwarded to anyone.
* A row that drains in the same cycle as a publish to it takes a new entry (or
  the drain is held). It must not be written into the draining entry.

Grant lane model
----------------

Size and timing
~~~~~~~~~~~~~~~

Two flows, each with up to three doorbells of one byte budget per run, a window
of one budget and one path. The grant pipeline has a pop (or attention serve)
cycle, a read one cycle later and the decision two cycles after that, so the
same-flow round trip is four cycles. Ready-list pops, attention serves and the
wheel delay are chosen freely every cycle, which covers any priority between
them. A doorbell and an ACK publish may arrive in any cycle. A table write
(DOORBELL_COUNT, PARAM_PATH C) is readable by the grant lane from the second
cycle after the write, as through a registered write into a 1R1W RAM.

What it checks
~~~~~~~~~~~~~~

* No lost wakeup: a flow that is idle or blocked while it has backlog and room
  always has a wake under way. A wake is a set attention bit, a doorbell write
  not yet readable for an idle flow, an ACK write not yet readable for a
  blocked flow, or an attention op that has not read yet or has read an
  eligible state.
* A flow is in the pipeline exactly while its run state says so, and at most
  one op holds it.
* Grants never exceed the backlog or the window.
* No deadlock. A stranded flow with nothing left to arrive is also reported
  here.

What it leaves out
~~~~~~~~~~~~~~~~~~

* Path choice, byte budgets, pacing times and the wheel itself. A scheduled
  flow is simply poppable.
* Window raises, eligibility changes and gap drops. They wake a flow through
  the same rule as the ACK, which is modelled.
* Probe requests, commands and spill installs as attention sources.
* The rule that the attention server gets one slot in 64 (a bound on latency,
  not on correctness).

Rules for the RTL
~~~~~~~~~~~~~~~~~

* A doorbell sets the flow's attention bit when the flow is idle or in the
  pipeline. An ACK publish (and any event-lane op that opens room) sets it when
  the flow is blocked or in the pipeline.
* The run state is sampled, and the bit set, in the last cycle before the new
  table value becomes readable by the grant lane. With a plain 1R1W RAM that is
  the write cycle, and every register added on the write side delays the
  attention set by one cycle. Sampled earlier, the flow can be popped in between
  and read the old value while its run state still said scheduled.
* At its decision the grant pipeline clears the bit, and if the bit is set in
  that cycle an idle or blocked outcome becomes a return to the ready list. The
  model does not track when the bit was set, so a bit set before the pop also
  causes one extra pass, which is harmless.
* A set and a clear of one bit in the same cycle leave it set.
* The attention server skips flows in the pipeline. Serving a scheduled flow
  only clears its bit.
* An attention op on an idle or blocked flow puts the flow in the pipeline
  until its own decision, which settles the run state from what it read:
  scheduled if eligible, blocked if there is backlog but no room, idle
  otherwise, with the same cancel rule as a grant. The plan's "schedules it if
  now eligible" leaves a flow idle when it has backlog but no room, and an idle
  flow is not woken by ACKs.

Directed tests
--------------

Each test below is a counterexample the model found for a plain reading of the
plan. Cycle numbers are the model's. In the RTL the same pattern is repeated for
every spacing from 1 to the pipeline depth, because the failing spacing depends
on the real stage counts.

Event lane
~~~~~~~~~~

E1, late field lost without the publish refresh
  Cycle 0, an ACK on flow 0, path 0. Cycle 2, a second ACK on flow 0, path 0
  (one idle cycle between). The second op reads while the first sits between
  the modify stage and the late stage, and the first publishes before the
  second reaches its late stage. Expected: the flow rate sum and the window
  after both ops equal the reference model's (both updates applied). In the
  RTL, sweep the gap between the two events from 0 to 15 idle cycles, with
  ops that change a late field (window, path rate, flow rate).

E2, path fields matched by flow only
  Cycle 0, an ACK on flow 0, path 0. Cycle 1, an ACK on flow 0, path 1.
  Expected: each path row reflects only its own op (path 1 counts one update,
  not two). Paths 1, 0, 1 back to back show the same fault.

E3, early use of the window behind an epoch op
  Cycle 0, an epoch ACK on flow 0, path 0. Cycle 1, an ACK on flow 0, path 0.
  Expected: the second op is held at issue until the epoch op has passed the
  window update, and its window accounting uses the new window. Also check
  that an op on flow 0, path 1 is held behind it as well (issue is in order).

E4, write buffer checked by occupancy only
  With one entry per buffer: cycle 0, flow 0 path 0. Cycle 1, flow 0 path 1.
  Cycle 5, flow 1 path 0. The first op's row waits in the buffer, and the
  third op's read keeps the bank busy in the cycle the second op publishes, so
  the second op finds the buffer full although it was empty at its issue.
  Expected with the claim rule: no overflow, and every update present. In the
  RTL with two entries, issue ops to three different rows of one bank on
  consecutive cycles, followed at once by ops to three more new rows of the
  same bank, so the bank is read in every publish cycle. Expected: an op is
  held at issue, nothing overflows, every update present.

Grant lane
~~~~~~~~~~

All tests use one flow, one path, a window of one budget and a quantum equal to
the doorbell increment. The common start is: cycle 0, doorbell (backlog one);
the attention op serves the flow and schedules it; the pop at cycle 6 grants
(the window is now full) and reinserts the flow; the pop at cycle 10 reads at
cycle 11 and decides at cycle 13. Each test ends with an ACK that opens the
window. Expected in every test: a second grant follows within the wake
latency, and the flow is never left idle or blocked with backlog and room.

G1, doorbell does not wake a flow in the pipeline
  Doorbell at cycle 12, after the pop's read. The decision sees no backlog and
  goes idle. ACK at cycle 13.

G2, decision ignores the attention bit
  Doorbell at cycle 11, in the pop's read cycle (the read sees the old count).
  The bit is set at cycle 12, and the decision at cycle 13 goes idle and clears
  it. ACK at cycle 13.

G3, clear wins over set
  Doorbell at cycle 12. The bit is set in cycle 13, the decision cycle, which
  also clears it. ACK at cycle 13.

G4, ACK does not wake a flow in the pipeline
  Doorbell at cycle 9, so the pop at cycle 10 sees backlog but no room. ACK at
  cycle 12, after the read. The decision at cycle 13 goes blocked, and the
  window is open from cycle 14.

G5, attention server serves a flow in the pipeline
  Doorbell at cycle 10, in the pop cycle. The bit is set at cycle 11, the read
  at cycle 11 sees the old count, the attention server clears the bit at
  cycle 12, and the decision at cycle 13 goes idle. ACK at cycle 13.

G6, wake sampled at the publish cycle instead of at visibility
  Start as above, but the first grant's pop is at cycle 5 and the second pop
  at cycle 9. A doorbell and an ACK both arrive in cycle 9, the pop cycle,
  while the run state still says scheduled, so neither sets the bit. The read
  at cycle 10 sees neither, and the decision goes idle.

G7, attention op leaves a flow idle with backlog and no room
  As G3 with set winning: the flow goes idle with its bit set. The attention
  op serves it at cycle 14 and reads backlog but no room, and the ACK arrives
  at cycle 15, after that read. The attention op leaves the flow idle, and
  ACKs do not wake idle flows.
