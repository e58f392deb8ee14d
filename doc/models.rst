Protocol models
===============

We check the two lane pipelines cycle by cycle and the spill protocol message
by message with Murphi (Rumur) before the RTL is written. ``model/event_lane.m``
covers the event lane's context pipeline, ``model/grant_lane.m`` covers the
grant lane's run state and attention bitmap, ``model/spill.m`` covers the
messages between ``atr_spill``, the lanes and host memory, and
``model/install.m`` covers the order of one install across the lanes. Each model has a
block of design choices (boolean constants).
The checked configuration sets all of them, and the rules below are what the
RTL must do to match it. Clearing one choice gives a plain reading of the plan,
and every such reading fails with the counterexample given in the directed
tests (for the lane models) or in the spill model's own section.

Running
-------

``make model`` calls ``model/run.sh``. It generates each verifier with
``rumur``, compiles it with ``gcc -O2 -mcx16 -lpthread`` under
``build/model/``, and runs it. The spill model runs three times with different input budgets
(see its size below). The script then builds one mutant per design choice and
requires that mutant to fail with the expected message, so every check is shown
to be able to fail. The script exits non-zero if a model reports an error or a
deadlock, if a mutant passes, or if a tool is missing. It is not run in CI.

Deadlock detection is Rumur's default (stuttering): a state in which no rule
changes anything is an error. Each model has a "next run" rule that restarts
from reset once a run has finished cleanly, so only a stuck state counts.

Results
-------

Figures are from ``make model`` on a shared 8-core host under a load average
of 30 to 50, so times will be shorter on an idle host. The whole run took 19
minutes, most of it compiling the 31 verifiers (about 20 s each under that
load). That run generated the verifiers with three threads, and in it
``event_lane`` was stopped by the script's 600 s limit, which the script
reports as a failure. It failed the same way when run again alone, after
passing once with three threads in 256 s. The script therefore keeps Rumur's
default of one thread per core, with which ``event_lane`` passed alone in
189 s (the figure below). Every other row is from the full run with three
threads.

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
     - 189 s
   * - ``grant_lane``
     - no error
     - 123,603
     - 492,209
     - 8 s
   * - ``spill``
     - no error
     - 366,220
     - 1,214,742
     - 29 s
   * - ``spill_errors``
     - no error
     - 827,083
     - 2,969,148
     - 61 s
   * - ``spill_churn``
     - no error
     - 74,285
     - 441,456
     - 6 s
   * - ``install``
     - no error
     - 1,058
     - 2,467
     - 0 s
   * - 12 lane mutants
     - each fails with its expected message
     -
     -
     - 17 s or less each
   * - 14 spill mutants
     - each fails with its expected message
     -
     -
     - 1 s or less each
   * - 5 install mutants
     - each fails with its expected message
     -
     -
     - 0 s each

The ``install`` rows come from a separate ``make model`` run, in which every
other row passed as well (``event_lane`` in 154 s).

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
of one budget and one path. The window stands for the open test's bound
``W + 2^mtu_log2`` ("Grant decision"), which the model does not split. The grant pipeline has a pop (or attention serve)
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

Install order model
-------------------

``model/install.m`` checks the order of one install across the lanes, which
the spill model takes as one step. Like the spill model it is not cycle by
cycle: each rule is one step of one lane, and any delay between the lanes is
explored. It starts from a slot whose occupant has just been evicted from the
event lane and the doorbell path, and the installed flow's record reaches the
lanes. The start state chooses whether the grant lane still holds the evict,
with the previous flow live and backlogged in the wheel (a stalled grant port
holds it there), whether the evicted flow's wheel node still waits, whether a
stale attention bit is set, whether the installed flow has backlog from a held
doorbell, a parked ACK, or a doorbell that arrives after the last beat. Each of
the 64 starts runs to the end and restarts.

Steps:

* the event lane issues and publishes two install micro-ops in order. The
  first writes PARAM_PATH, the last writes PARAM_FLOW and may make a timer
  check due at once;
* the grant lane's evict, when it still waits, clears ``live`` in PACE on a
  slot no other grant-lane op holds, and leaves the node to pop;
* the grant lane's install op issues and retires, writing PACE, GRANTED and
  attention, on a slot no other grant-lane op holds, behind the evict;
* a pop of the wheel node or an attention op issues, reads PACE, then reads
  PARAM, then decides (grant, idle or back to the wheel, with the cancel rule
  of the grant lane model);
* the parked ACK replays and a due timer check runs, each reading GRANTED,
  behind the install micro-ops in the event lane. The spill unit starts the
  replay once the grant lane's install has retired;
* the spill unit sets attention after the replay, and a late doorbell sets it
  for an idle flow or one in the pipeline.

It checks that every grant of the installed flow reads PARAM_PATH and
PARAM_FLOW that the flow published, that every grant of the previous flow reads
the previous flow's, that replays and timer checks read the
restored GRANTED entries, that a flow with backlog left idle after its install
has a wake under way, and that nothing deadlocks.

It leaves out the doorbell path (its part comes first and is modelled in the
spill model), more than one path per micro-op, byte counts and windows (one
grant drains the backlog), path choice and probes, and any other flow of the
lanes.

Design choices and their counterexamples, each run by ``model/run.sh``:

``GRANT_WAITS_FOR_PUBLISH``
  Cleared, as the RTL first had it: the record's last beat arrives, a late
  doorbell gives the flow backlog, the grant lane's install retires and sets
  attention, and the attention op reads PARAM before either install micro-op
  has published. The grant carries the previous occupant's entropy. The
  directed test is the held-doorbell phase of ``top_spill_alias``, which
  checks the entropy of every grant against the model.
``SLOT_FENCE``
  Cleared, with the grant lane waiting for the publish: the last install
  micro-op publishes and makes a timer check due, and the check reads GRANTED
  before the grant lane's install has retired.
``REPLAY_AFTER_INSTALL``
  Cleared together with ``SLOT_FENCE`` and with no timer check due
  (``DUE_AT_INSTALL`` cleared): a parked ACK replays behind the two micro-ops
  and reads the previous occupant's GRANTED. This was the second order the
  RTL had, which failed ``spill_s3`` and ``spill_traffic``. Either choice
  alone keeps the replay safe here. The RTL has both, because the slot's next
  evict must also come after the installed flow's attention, which the model
  does not cover.

``INSTALL_AFTER_EVICT``
  Cleared, as the RTL first had it: the spill unit takes the evict as done at
  its handshake, the record's beats go out while the grant lane still holds
  the evict, the event lane publishes the installed flow's PARAM_PATH, and a
  pop of the previous flow, still live in PACE, reads it. The previous flow's
  grant carries the installed flow's entropy. The unit test is the slow-lanes
  case of ``spill_cases``.

With the first three cleared the model fails on the parked ACK first. The
checked model passes with all four set.

Spill protocol model
--------------------

``model/spill.m`` checks the messages of ``atr_spill``: misses, fetch, read
data, evict, write-back and its response, install, parked events and their
replay, held doorbells, fetch-back of recorded flows, host errors with retries,
create and destroy of an aliasing ID, and a reset with transfers in flight.
Unlike the lane models it is not cycle by cycle. Each rule is one message or
one op, taken atomically, and any interleaving of them is explored. A message
that the receiving state does not expect fails an assertion.

Size
~~~~

The model uses the smallest size at which requests collide:

* three IDs on two slots (IDs 0 and 2 share slot 0);
* two fetch entries, of which the fetch-back may hold one;
* two park entries and two write-back entries;
* one retry, so a second error on a transfer is final;
* at most two events per flow lifetime.

Each run starts with IDs 0 and 1 on chip and ID 2 in host memory, all live
and idle. Inputs are bounded per run, and a "next run" rule starts over once
everything has settled. The budgets are split over three runs. A single run
with all of them passed 10 million states in ten minutes without finishing,
and two events, two doorbells and two commands together did not finish in
four minutes on one thread:

.. list-table::
   :header-rows: 1

   * - Run
     - Events
     - Doorbells
     - Commands
     - Host errors
     - Resets
   * - ``spill`` (traffic)
     - 3
     - 2
     - 0
     - 0
     - 0
   * - ``spill_errors``
     - 2
     - 2
     - 0
     - 2
     - 0
   * - ``spill_churn``
     - 2
     - 1
     - 2
     - 0
     - 1

Commands name ID 2 only, so after a reset only ID 2 can be created again.
A doorbell carries a count of 1 or 2 chosen freely, so late and duplicated
counts are covered.

What it checks
~~~~~~~~~~~~~~

The flow's data is a version counter (events applied) and a lifetime bit that
toggles at every create, so a record of an earlier flow with the same ID never
looks current. The record also carries the producer count and the granted
count, and a flow has work while the first is ahead of the second.

* Ownership: a live flow has exactly one authoritative copy, on chip, in a
  write-back buffer entry without its response, or (when neither) in host
  memory, and that copy holds the flow's latest data.
* Data: an install takes the record the last write-back wrote.
* Order: every event is applied in arrival order, parked ones before later
  ones, and an accepted event is either applied or dropped and counted.
* Doorbells: an installed flow holds the latest producer count accepted for
  it, whatever order held doorbells came in.
* No stranded flow: a live flow with work that is off chip has a fetch entry
  or is recorded for fetch-back.
* IDs: an ID that is not live never passes the ID table, never starts a fetch
  and is never installed.
* Nothing is in flight during the init sweep, and a parked event always
  belongs to a flow being fetched.
* No deadlock, as for the lane models. The event and doorbell streams are
  modelled with a head beat that holds the stream while it cannot be taken,
  so back-pressure that never ends shows up as a deadlock.

Decisions
~~~~~~~~~

The plan left these open, and the model fixes them as follows:

* One fetch entry per slot. A miss on a slot that is being fetched for
  another ID holds its stream. A second fetch for the slot would have to evict
  a flow that was installed but had not yet replayed, and with 4,096 slots the
  wait is rare.
* A doorbell for a flow that is off chip starts a fetch and is held in the
  flow's fetch entry as one count, the later of old and new. A doorbell means
  backlog, so the flow must come back to be granted, and the fetch entry bounds
  the storage to 16 counts.
* Install writes the saved DOORBELL entries as plain writes, then applies the
  held count as an ordinary doorbell. The slot's old entry belongs to another
  flow, so a signed compare against it means nothing.
* A fetch, and a create, wait for any write-back of the same ID to get its
  response. A destroy waits for the flow's fetch and replays. With these, one
  ID has at most one write-back in flight and never has a copy on chip at the
  same time.
* The occupant of a slot is evicted only once its own replays are done, and
  an evict waits for a free write-back entry.
* Write-back data stays in its entry until OKAY, and a failure cancels the
  flow's fetch, including one that waits for the failed write-back.
* A failed ID answers a create with EXISTS and a destroy with OK.
* The host port is reset with the engine, so no response crosses a reset.
  A write-back in flight at the reset lands or not, chosen freely. The ID
  table and the record store are RAMs, which hold stale contents until the
  init sweep clears them.
* The record store is a bitmap of one bit per ID, so it cannot be full.

What it leaves out
~~~~~~~~~~~~~~~~~~

* Timing. The lanes are atomic here: an evict, an install and a replay are
  one step each, and the evict ops in the three lanes are one step. Their
  order inside the pipelines is the lane models' job. The RTL holds the one
  step for the install's part by starting an install, or a create of the
  slot, only once every lane has returned the evicted record, which the
  install model checks.
* Generations and DOORBELL_GEN. An event with an old generation for a live ID
  behaves as any other event here, and its rejection happens after install.
* Inflight, timers and probing paths. Work is backlog only.
* The fetch-back scanner's rotation and its time bound. A recorded flow may be
  fetched back at any step, and a flow that never is would show up as a
  deadlock only once the inputs have run out.
* Livelock. Two flows with work on one slot may evict each other without end,
  which the rotation allows by design. Deadlock detection does not see this.
* Partial writes. A write that fails leaves the record either fully written
  or untouched.
* The error record's content and the counters.
* A write-back that lands after the reset has ended. The decision above rules
  it out, and no check covers a host port that breaks it.

Counterexamples
~~~~~~~~~~~~~~~

``model/run.sh`` clears one choice at a time, on the smallest budgets that
show its counterexample, and requires the failure. Each trace below is the
shortest the model found. In each one the checked model keeps the rule named.

S1, fetch does not wait for the write-back response
  An event for ID 2 evicts ID 0 and installs ID 2. An event for ID 0 then
  fetches it while its write-back still has no response. The read returns,
  ID 2 is evicted, and ID 0 is installed while its write-back is still in
  flight, so two copies exist, and with an event applied before the evict the
  read returns the old record. Rule: a fetch reads only after the flow's
  write-back has its response.

S2, new events bypass the replay
  An event for ID 2 parks and is fetched. Right after the install a second
  event for ID 2 is applied before the parked one replays. Rule: until the
  last parked event has replayed, new events of the flow park behind it.

S3, held doorbell applied before the restore
  A doorbell with count 1 for ID 2, which is off chip, is held. At install the
  held count is applied to the slot's old entry and then overwritten by the
  saved count 0, so the flow's backlog is lost. Rule: the saved entries are
  written first, then the held count.

S4, held doorbell overwritten by a late one
  Doorbells with counts 2 and then 1 arrive for ID 2 while it is off chip. A
  held count that takes the last doorbell installs 1. Rule: held doorbells
  merge to the later count as a signed difference.

S5, write-back data dropped on an error
  An event is applied to ID 0, then a miss on ID 2 evicts it, and the
  write-back's response is an error without the write having landed. With the
  buffer entry freed, host memory holds the record from before the event and
  no copy holds the latest one. Rule: write-back data stays until OKAY and is
  retried.

S6, failed write-back leaves the waiting fetch
  ID 0 is evicted for ID 2, and an event for ID 0 starts a fetch that waits for
  the write-back. Two error responses fail ID 0. The fetch, no longer waiting,
  reads the old record and installs a failed flow. Rule: a failure cancels the
  flow's fetch entry.

S7, parked events kept after a failed fetch
  An event for ID 2 parks and the fetch gets two error responses. Without the
  drop, the parked event stays with no fetch to replay it, and the park entry
  leaks. Rule: a failure drops and counts the flow's parked events.

S8, evicted flow with backlog not recorded
  A doorbell gives ID 0 backlog, and a miss on ID 2 evicts ID 0. Nothing will
  bring ID 0 back (review case R2-1). Rule: an evicted flow with work is
  recorded for fetch-back.

S9, destroy during a fetch
  An event for ID 2 parks and a destroy of ID 2 runs before the install. The
  parked event is neither applied nor dropped, and the install would bring
  back a destroyed flow. Rule: a destroy waits for the flow's fetch and
  replays.

S10, create while the ID's write-back is in flight
  ID 2 is evicted for ID 0, destroyed and created again while its old
  write-back has no response. The new flow is on chip while a write-back of the
  old one is in flight, and a later fetch could read either. Rule: a create
  waits for the ID's write-back response.

S11, responses across a reset
  An event for ID 2 issues a read, and a reset follows. If the host port is not
  reset with the engine, the read data arrives for a fetch entry that is idle.
  Rule: the host port is reset with the engine.

S12, ports open during the init sweep
  Right after a reset an event for ID 0 is taken before the sweep has cleared
  ID 0's entry, which still says live, and it starts a fetch of a record from
  before the reset (review case R2-5). Rule: no port accepts a transfer until
  the sweep ends.

S13, no ID table
  ID 2 is destroyed, and a late event for it starts a fetch. Rule: only a live
  ID starts a fetch.

A fourteenth mutant never issues a fetch read and must deadlock, which shows
that a fetch that never completes is caught.
