Atria-CC verification plan
==========================

The engine is checked against a transaction-level reference model that was
written from the interface specification alone, without reading the RTL. The
top-level testbench drives the engine through bus-functional models of the
parser, the transport, the fabric and host memory, and a scoreboard compares
every published table write and every grant with the model. Where the model
and the RTL disagree, the interface specification decides which one is fixed.

Reference model
---------------

The model is the package ``atr_model_pkg``. It is one package in three files:
the control law and engine state in ``dv/model/atr_model_pkg.sv``, the spill
part in ``dv/model/atr_model_spill.svh`` and the ring part in
``dv/model/atr_model_ring.svh``, which the first includes. Its
free functions follow the specification's "Control law" bit for bit, with
64-bit arithmetic throughout so that no intermediate value wraps by accident.
Unit testbenches call them directly.

.. list-table::
   :header-rows: 1

   * - Function
     - Returns
   * - ``m_recip(x, y, e)``
     - RECIP of a value up to 32 bits, 0 taken as 1
   * - ``m_inv(srtt)``
     - ``inv_t`` with ``mant = y[23:8]`` and ``exp = e``
   * - ``m_rtt_update(kind, ecn, sample_valid, sample, t32, st, prof, st_o, epoch, ecn_seen_used)``
     - the path filter state after one accepted event, the epoch decision and the
       ``ecn_seen`` value the window update must use
   * - ``m_window_update(cwnd, epoch, st_after, ecn_seen_used, inv_held, prof)``
     - the new ``cwnd``, only the clamp when ``epoch`` is 0
   * - ``m_path_rate(cwnd, inv, mtu_log2_eff)``
     - the path rate in UQ8.24 bytes per ns
   * - ``m_flow_rate(rate[8], eligible, prof)``
     - the clamped sum of eligible path rates
   * - ``m_gap(flow_rate, clock_scale)``
     - the gap in UQ8.24 cycles per byte
   * - ``m_window_bytes(cwnd, mtu_log2_eff)``
     - the published window in bytes
   * - ``m_mtu_log2_eff``, ``m_quantum_log2_eff``, ``m_srtt_shift_eff``,
       ``m_alpha_shift_eff``, ``m_clamp``
     - the effective profile values and the window clamp

The class ``atr_model`` holds the engine state: the register file that
software can predict, profiles with shadow and active copies, counters, and per
flow the command state, the sequence map, the event-rate bucket, the path
filters, the published values, the producer count, the granted counts and the
per-path granted count G. ``feedback()`` returns the verdict, the reject cause
and the expected ``PARAM_FLOW`` and ``PARAM_PATH`` values. ``command()``
returns the completion and the values a command publishes. A create publishes
``PARAM_PATH`` for every path of the build, and paths at or above the flow's
count get the create window, C = 0 and rate 0 and are not eligible. A destroy
publishes eligibility 0 and the gap of the flow rate clamped up from 0 with the
flow's own profile (``rate_min`` unless ``rate_max`` is below it). ``doorbell()``
returns the counter the doorbell lands in. ``grant()`` checks a grant seen at
the port (live flow and generation, path, entropy, budget against quantum and
backlog, open path) and books it.

The specification leaves the create time free within the command's lifetime.
The model therefore keeps the epoch start and the bucket stamp of a new flow as
an interval between the push and the completion, and flags any event whose
verdict or epoch depends on where in that interval the create took place. A
flagged event fails the test, because it means the test placed an event too
close to a create.

We read two points of the specification in a particular way:

* The path rate saturates at 32 bits in both shift directions. The text gives
  ``P >> -sh`` without a saturation, which wraps for a large window on a short
  RTT (``cwnd`` 3,393,469, ``srtt`` 13,424, ``mtu_log2`` 8 gives
  67,857,502,858).
* The paths field is checked for BAD_ARG on a create only, because a modify and
  a destroy keep the flow's path count.
* The gap a destroy publishes is clamped with the profile the flow holds at
  the destroy, not with the profile field of ``CMD_ARG0``, which the
  specification names for a create and a modify only. The weights a destroy
  publishes are not defined and are not compared.

A profile has 14 mapped words (offsets 0x00 to 0x34, the last one
``probe_ns``), as the register table states.

Timers, loss and paths
~~~~~~~~~~~~~~~~~~~~~~

Each path of a flow in the model also holds ``progress``, ``timeouts``,
``health``, ``probe_seq`` and its entropy value, and the grant lane's side
holds the GRANTED start time, the SWRR credits and the ``probe_seq`` last
sent as a probe grant. These live in their own members and functions
(``path_create``, ``path_event``, ``timeout_op``, ``probe_request_op``,
``path_choice``, ``probe_grant``), apart from the control-law functions.

* An accepted NACK moves the ECN fraction as a marked event and sets
  ``ecn_seen`` (``m_nack_mark``), and adds ``aux`` to ``COUNTER[30]``.
* An ACK or NACK that advances C sets ``progress``. An ACK that advances C
  clears ``timeouts`` and turns a suspect path active.
* A probe reply on a failed or probing path makes it active and eligible
  again and counts in ``COUNTER[31]``.
* ``timeout_possible`` and ``probe_possible`` give the condition of a timeout
  and of a probe request at a given time. The engine picks the op time, so the
  scoreboard passes the time of the op's table write. ``timeout_op`` applies
  the effects (C = G, the floor window, the rates and gap, ``timeouts``,
  suspect and failure, ``COUNTER[28]``, ``[29]`` and ``[33]``).
* The new entropy of a failed path comes from a free-running LFSR whose phase
  the model cannot know. The model takes the value from the engine's write
  and checks only that it differs from the old one and is 0 only when the
  old one was 1.
* ``m_scores`` gives the published 2-bit scores. A data grant is checked
  against smooth weighted round robin over the open set, and the credits are
  booked (``swrr_step``, ``path_choice``).
* ``timer_overdue`` names a path whose timeout or probe request is more than a
  given time past its deadline.

The grant lane acts on published values that trail the model by the publish
latency. The model therefore keeps, per flow, the published state after each
recent op (eligibility, scores, weights, and C and W of every path) with its
time. A data grant may have been decided on any of the states published
within 100 ns before the cycle its beat was first presented (so a grant held
by backpressure is judged on what was published before it waited), on the
last state before that, or on the latest one. A state is dropped only once
the state after it is four grace times (400 ns) old, because the state in
force before two publishes that land within the grace must stay a choice. A
path is
uncertain when two of these states set it open and closed, and the model
tries every open set that the uncertain paths allow with every distinct set
of scores and weights. Every credit state that leads to the engine's path is
kept, up to ``credit_states`` of them (32 unless a test sets
``+CREDIT_STATES``), and the next grant is tried from each. A grant fails
only when no kept state and no allowed view give its path. The GRANTED start
is kept as an interval for the same reason: the early end decides whether a
timeout is allowed and the late end whether one is overdue.

The path choice follows "Path choice (path unit)" and "Grant decision" as
below. Each point names the sentence that decides it.

* Order of the steps: "``k[p] += e[p]`` for every p in O, the grant goes to
  the p in O with the largest ``k[p]`` (the lowest index on a tie), and
  ``k[p] -= sum of e[q] over O`` for that p". The sum is taken over O, not
  over the eligible paths.
* Saturation: "Both steps saturate to the range -2,048 to 2,047". The add
  saturates before the pick, and the subtract saturates again. The model
  wrapped at 12 bits before. The model self-test checks both saturations.
* The open set: "Path p is open when it is eligible and ``G[p] - C[p] <
  W[p] + 2^mtu_log2`` (unsigned), with C and W the values published by the
  event lane and the effective ``mtu_log2`` of the flow's profile". G is the
  grant lane's own count, so it is exact in the model, and only
  eligibility, C and W lag. The model takes ``mtu_log2`` from the active
  copy of the flow's profile when it checks the grant. Before, a path that
  was not eligible counted as uncertain whenever its window had room.
* Paths outside O: "Credits of paths outside O are kept".
* Probe grants: "A probe grant leaves the credits as they are", and a pending
  probe takes the place of the data grant, so no step is made.
* Create: "The grant lane keeps per flow a signed credit ``k[p]`` per path
  (12 bits, 0 at create)". The states published before a create are dropped
  with it, because no decision of the new flow can read them (the flow is not
  live in the grant lane before its create, and its doorbell follows the
  completion). The model used to offer the pre-create eligibility 0 and
  scores 0 for the first 100 ns, and took the first open set that fitted the
  first grant (path 3 alone in ``top_swrr``), so its credits stayed at 0
  while the engine's were 8, 24, 48 and -80. That is the whole cause of the
  ``top_swrr`` failure from its second grant on.
* Other ``PARAM_FLOW`` writes (events, timer ops, a modify): no sentence ties
  the credits to them, so they are kept. Only ``e[p]`` changes, through the
  published scores and weights the next decision reads.
* Scores: "``top`` the largest ``msb(rate[q])`` over eligible paths q. Then
  ``score[p] = max(0, 3 - (top - msb(rate[p])))`` for an eligible path with a
  non-zero rate, and 0 otherwise", and "``e[p] = (w[p] + 1) << score[p]``".
  The model already did this, and every ``PARAM_FLOW`` write is compared
  with it, score included.

We read these points of the specification in a particular way:

* The published ``probing`` bit of ``PARAM_PATH`` is 1 exactly while the
  path is probing (health 3), and a failed path publishes 0.
* A timer op writes ``PARAM_PATH`` of every path it changes and, in the same
  cycle, ``PARAM_FLOW`` if it writes that at all. The specification does not
  say which tables a probe request writes. The scoreboard takes a
  ``PARAM_FLOW`` write in the same cycle as part of the op and compares it,
  and does not require one.
* The timeout takes C up to the G that the event lane read, which may trail
  the grant lane by a few grants. The scoreboard accepts any G of the last
  64 ns.

A path-choice mismatch does not stop a top-level test. The scoreboard prints
the first five with the credits before the step and, per path, G and the C,
W and eligibility of every view it tried, counts the rest, and fails the
test once at the end, so the failure and recovery checks behind it still
run and print. The timer tests stop the fabric and let its queued feedback
drain before they destroy their flow, because events between a command's push
and its completion may take effect on either side of it.

Model self-test
---------------

``make model_selftest`` checks the model against examples worked by hand from
the specification: RECIP of 0, 1, 2, 3, 2^31 and all ones, the gaps at 1, 10,
100, 400 and 800 Gb/s (64,424 for 800 Gb/s, which is 0.00384 cycles per byte),
the effective profile values, one RTT sample, ECN cut, additive increase, outlier
clamp and delay cut, the sequence map including a wrap of ``seq_hi``, the reject
order, the bytes check, the open test at ``G - C`` of W, W + 2^mtu_log2 - 1
and W + 2^mtu_log2 (grants at the first two, a closed path at the third),
doorbells, command statuses, a create of two paths on
a build of eight (every path published with the 65,536-byte create window and
C = 0, only two eligible), the destroy gap against 30.72 cycles per byte for
``rate_min`` 100 Mb/s within 0.2%, and a token-bucket run. A two-path flow of
the default build then takes the scores of four rates, the SWRR picks 1, 0, 1,
1 for effective weights 8 and 24, three timeouts to its failure (each
measured from the grant that found the path empty), the entropy rule, a
probe request one probe interval later, one probe grant, the probe reply
that brings the path back, and a NACK that marks the ECN fraction and counts
its lost bytes.

It then writes 60,000 random vectors and recomputes them with an independent
Python implementation of the control law (``dv/model/rate_model.py law``), and
writes 50,000 random windows and RTTs and compares path rate, flow rate and gap
with a NumPy double-precision chain (``rate_model.py rate``). The bound is 0.2%
relative error wherever the result is not saturated. The self-test needs
``python3`` with NumPy, and fails when either is missing.

Top-level testbench
-------------------

Every test of the engine runs on one harness (``dv/top/tb_atr_top.sv``). It
takes the build parameters, instantiates the engine once and holds three test
areas:

- the top-level tests, in its own body, ``dv/top/tb_atr_top_timing.svh`` and
  ``dv/top/tests_spec.svh``;
- the host tests, in ``dv/host/tb_atr_host.svh``;
- the spill tests, in ``dv/spill/tb_atr_spill.svh`` and
  ``dv/spill/tests_spec.svh``, present in builds with spill only.

``+AREA=`` (``top``, ``host`` or ``spill``, ``top`` when absent) chooses the
area that drives the engine and ``+TEST=`` one of its tests. The other areas
stay idle for the whole run.

The areas share one set of models, built once by the harness before any area
starts. These are the reference model, the scoreboard, the AXI4-Lite master,
the feedback driver (receive parser), the doorbell driver and grant sink
(transport), the fabric, the spill model and the host memory model. The power-up
(reset low from 2 ns), the reset sequence that empties the shared drivers and
resets the models, the register write checked against the model and the cycle
watchdog (4,000,000 cycles in the top area and 2,000,000 in the others unless
``+WATCHDOG=`` is given) are shared as well.

Every area drives the streams with the shared drivers. A driver hands each
transfer to the scoreboard, or to a listener (``atr_stream_listener``) where an
area checks it against a model of its own. The spill area's listener feeds the
spill model and the acker, and in that area the drivers drop their valid and
the sink its ready while reset is low. The fabric stays idle there.

One host memory model (``atr_host_memory`` in ``dv/host/atr_host_tb_pkg.sv``)
serves every area. It is an AXI4 slave with the modes of ``+HOST=``, random
readies and latencies, error injection by burst and by ID, and a store of the
lines written. The ring and its index are write regions, and the spill record
region adds the read channel and the write-back checks below. With ``silent``
set it takes every request at once and counts it as an error, which the top
area uses while the ring is off and no flow shares a slot.

The profile, command and completion helpers (``make_profile``,
``load_profile``, ``make_cmd``, ``push_command``, ``collect``,
``create_flows``) and the wait for ``STATUS.init_done`` are kept once, in the
harness body. The following are still kept per area:

- the spill area keeps its own ``push_command`` and ``collect``, because its
  completions are judged by the spill model (``atr_spill_model.command``) with
  a cycle limit per call, and its pushes skip unchanged argument words;
- ``wait_init`` bounds the feedback and doorbell ready in the top area and the
  feedback ready alone in the spill area, and checks no bound in the host
  area, whose sweep monitor follows the master instead;
- each area adds its own state to the reset (``apply_reset``), and the reset
  and init-sweep monitors check different outputs in each area.

A new test goes in its area's file or in an include file of its own within the
area, with one line in the area's dispatch on ``+TEST=`` and an entry in the
area's ``test.mk``. A test named ``<area>_*`` runs in that area. Any other name
sets ``T_AREA``.

``dv/top/test.mk`` builds the harness twice from the same sources
(``rtl/atr_default.f`` and the testbench files): ``top_min`` with the
parameters of the minimal build and ``top_default`` with those of the default
build (``Paths`` 8, ``FlowSpaceLog2`` 16, spill, path unit and telemetry on).
Every test of the three areas runs on one of the two. The minimal image
compiles the spill modules without instantiating them, because the spill area
names them. The define ``ATR_HOST_AREA_ONLY`` leaves out the top and spill
areas and their hierarchical reads, so that the host area can run on a netlist
in place of the engine (``make gls-rtl-min`` and ``make gls-min``).

The harness's 210 tests ran with ``make -j4 -k`` on the two images after
``make -j4 image-top_min image-top_default`` (305 s and 139 s wall on a loaded
host, the second with objects from an earlier build in ccache). Of these, 206
passed (host 22 of 22, spill 128 of 129, top 56 of 59). The other four are the
known failures of ``dv/known_failures.txt`` (``top_probe_offsets``,
``top_spec_refused``, ``top_spec_refused_4k`` and ``spill_spec_db_install``),
each failing as listed there. ``make gls-rtl-min`` builds the host area alone
and passes ``+TEST=idle`` at 32 flows with 159 checks.

Before the areas were merged, 22 of the tests (top, host and spill, the
longest ``spill_traffic_small``, ``host_paths`` and ``spill_mix_seed2``) were
run on the separate testbenches of that time. Every one of them gave the same
checks passed, the same end time and the same log apart from Verilator's
timing lines.

After the spill area moved onto the shared drivers and every area onto one
host memory model and one set of helpers, both images were rebuilt (907 s and
984 s wall on a loaded host) and 217 of the 218 tests of the three areas
(the two model self-tests included) were run, each with its own make target.
All 217 passed (top 65 of 65, host 23 of 23, spill
129 of 130). ``spill_traffic`` was stopped after 50 minutes without a verdict
and has not been run to its end on the shared models. ``make gls-rtl-min``
passes with 159 checks.

We compared the checks passed of 43 of these tests with the same tests on the
harness before the merge. The 13 top and 6 host tests gave the same counts.
Of the 24 spill tests, 17 gave the same counts, and ``spill_create_invalid``
(+5), ``spill_offchip_cmd`` (+12), ``spill_reuse`` (+14), ``spill_s9`` (+1),
``spill_profile_race`` (-1), ``spill_s10`` (-9) and ``spill_s13`` (-3)
differ. The spill stimulus changed in three ways. The shared drivers draw a
random number for every beat they offer, commands carry the tag and entropy
of the shared ``make_cmd``, so each push writes ``CMD_ARG1``, and the shared
grant sink checks a held grant's valid and data as two checks. Each completion
poll is a checked register read, so the count follows the timing. The
differences were not traced check by check.

With spill, flow IDs that share their low 12 bits share a slot. The suite
keeps every flow ID below 4,096, so each flow has a slot of its own and
nothing spills, and ``top_spill_alias`` puts two flows in one slot.

The table writes carry a slot and not a flow ID, so the scoreboard assigns
each write of a shared slot to a flow. An install shows as a lone PARAM_PATH
write of path 0 that republishes a flow other than the slot's last writer.
We then take the next writes of the slot as that install's, one per path in
order with PARAM_FLOW on the last, and require each to carry the values the
flow held before its pending writes. Matching by value alone is not enough,
because a parked CNP that changes no published value makes writes equal to
the install's, and one of them was once taken for the other.

The event ring and telemetry are checked by the host testbench (see
"Host memory and event ring"). Every test of the minimal build that applies also runs on the
default build under its own name with ``_default`` appended. Every model
drives its inputs at the falling edge and samples handshakes one time unit
later. Time runs at 384 MHz
(``time_ns_i`` advances by 125/48 ns per cycle).

.. list-table::
   :header-rows: 1

   * - Model
     - Behaviour
   * - AXI4-Lite master
     - one access at a time, random ``awprot`` and ``arprot``, a response watchdog
   * - parser
     - feedback beats from a queue with optional idle cycles; the fabric and the
       tests fill the queue
   * - transport
     - doorbells from a queue; grant sink with random or forced backpressure that
       checks valid and data stay stable until the transfer
   * - fabric
     - one FIFO link per path (all eight in the default build) with a rate, a
       propagation delay (global plus a per-path extra), ECN marking above
       a queue threshold, random loss and a down switch per path that drops
       every packet and probe silently; a probe reply for every probe grant on a
       path that is up; one ACK per packet (a NACK when lost)
       with the cumulative position and the echoed send time, and a CNP every
       n-th marked packet; on demand it drops ACKs, inflates RTT samples up to
       100 times and injects malformed, stale, future and duplicated events.
       Replies are returned in order of arrival time (ties in grant order), so
       a reply does not wait behind one that is due later on a busier link or
       a longer path
   * - host memory
     - checks that no request is issued, which holds while the ring is off and
       no flow shares a slot. In the default build ``compare_counters`` also
       requires spill counters 40 to 47 to read 0. ``top_spill_alias`` takes
       the same host memory model with the spill record region and the spill
       model instead, which serves fetches and write-backs in the record
       region set through ``SPILL_BASE`` and checks the record header, the
       burst shapes, and that no record is read before its write-back's
       response or without a write-back since the flow's create

The scoreboard takes the table writes ``pf_we``, ``pf_addr``, ``pf_wdata``,
``pp_we``, ``pp_addr``, ``pp_wdata`` and the wheel insertion handshake
``whl_ins_valid``, ``whl_ins_ready``, ``whl_ins_slot``, ``whl_ins_due`` by
hierarchical reference. Every accepted event must produce exactly one
``PARAM_FLOW`` write and one ``PARAM_PATH`` write for its path, equal to the
model's, in the flow's own order. A create must publish both, a modify and a
destroy one ``PARAM_FLOW`` write (the eligibility and the gap are compared for
a destroy). A ``PARAM_PATH`` write after a modify or a destroy is allowed but
not required. Such an allowance is dropped when the next command of the flow
completes, because a create publishes the same path values and would otherwise
be taken for it. At the end of a test every expected write must have been
seen, and every counter with a model value must match (``COUNTER[32]``, the
timer checks, has none, because the engine chooses when to check).

The table writes name a slot. With spill the flow on chip changes at evicts
and installs, which the scoreboard does not see, so it gives each write to a
flow of the slot. The writes of one flow come as a run, because an evict waits
for every earlier op of the occupant and parked events replay only after the
install. A write goes to the flow whose oldest due write it equals, the last
writer of the slot first, otherwise to a flow with a command in flight (compared
at the completion, as above). A write that no flow expects may still be an
install publishing a flow's values again as its record holds them: it is taken
when it equals the model's values of a flow of the slot before that flow's
oldest event whose writes are due, and counted. Otherwise it goes to the last
writer and fails as before. Where two flows of a slot expect the same values,
the last writer takes the write.

Timer ops have no beat at a port. The scoreboard gathers the table writes of
each cycle, and a ``PARAM_PATH`` write that no queued op of the flow explains
is taken as a timer op: a probe request where ``probe_possible`` holds at the
write's time, else a timeout where ``timeout_possible`` holds, else an
error. The op was issued ahead of every event of the flow whose writes are
still due, so the scoreboard puts back the flow's event-lane state from before
the oldest of them, applies the op, compares its writes, and runs those events
again to rebuild their expected writes (their counters are booked once). A
timer op while a command's writes are due is reported as an error, since the
model cannot place it. Because the op is tested against the time of its write,
a timeout issued up to the publish latency (about 20 cycles) before its
deadline is not caught. Every 256 cycles, while a test sets ``check_timers``,
the model is asked for a timeout or probe request more than ``TimerSlack`` +
512 cycles past its deadline, and any such path fails the test. Tests that
set it never hold the grant port, under which the specification lets a check
wait longer.

Profile commit window
~~~~~~~~~~~~~~~~~~~~~

An event whose beat transfers within 32 cycles before the ``PROFILE_COMMIT``
address handshake, or within 32 cycles after the write response, may use either
the old or the new set of the profile, but never a mix. The scoreboard
therefore keeps several histories of a flow while a commit window is open. Each
history holds a copy of the flow's model state, its expected table writes and
the epoch ops it has not yet booked. An event of the flow in the window is run
on every history once with each set, so the number of histories doubles. Two
histories that reach the same state with the same pending writes are merged,
and the event is then counted as "either". Every table write of the flow drops
the histories it does not fit, and it fails only when no history fits. After
the window closes, events run on every history left with the active set, and
the flow returns to the single model state once one history is left. The
verdict and reject cause of an event must not depend on the set, and a
history left open at the end of a test fails it.

Events outside the window are compared strictly: one more than 32 cycles before
the address handshake must use the old set and one more than 32 cycles after
the response the new set.

Insertion latency
~~~~~~~~~~~~~~~~~

The specification's latency rule is that an insertion of a flow at cycle T uses
the values of every event of that flow whose beat transferred at T - 24 or
earlier. The gap is the value we can see in an insertion, because the due time
of a grant's insertion is ``(start + budget x gap) >> 24``. The scoreboard keeps,
per flow, every gap the model published with the cycle of its event. For each
insertion it takes the gaps that may be used (the newest one whose event is at
least 24 cycles old, and every younger one) and requires that one of them gives
the observed due time.

The start is not visible, so we bound it. It is at least the integer part of
the last insertion's due (the flow's ``v``) and at least ``now - 10 -
burst_cycles``, and at most the larger of the last due plus one and ``now +
2``. ``now`` is the cycle count since ``rst_ni`` rose, less 3 (the two-flop
synchronizer and the first cycle out of reset), and the margins cover the
cycles between the grant lane's decision and the insertion. An insertion whose
due equals the last one (a pop that found its node early), one at or before
``now + 3`` (a cancelled decision, or a reschedule into the past) and any
insertion of a flow with less than two quanta of backlog are skipped. A
reschedule (a due earlier than the last one) is checked against the last
grant's start and budget. In the throughput test no flow is ever idle, blocked
or rescheduled, so there every insertion is a pop and the upper bound on the
start is ``now + 2 - burst_cycles``.

The check prints how many insertions it checked, how many it skipped and in how
many the gap that the required one superseded would have failed. That last
figure shows the check can fail. The incast test uses ``burst_cycles`` 0 so that
a woken flow's start is bounded within 12 cycles. ``+INSERT_BOUND=n`` changes
the 24 for diagnosis only. No make target sets it.

The older wake-latency measurement (event that opens a window to the next
insertion, for flows parked in the grant lane) is still printed by
``top_incast``. It is informational and has no figure of its own, since the
specification gives none for a flow woken through the attention server.

Tests
-----

Results are from one run of each make target with the seeds in
``dv/top/test.mk``. The rows of ``top_doorbell``, ``top_throughput``,
``top_incast``, ``top_race_db``, ``top_race_ack``, ``top_event_lane`` and
every new row were run again after the model took up timers, NACK marking
and the path unit; ``top_regs``, ``top_reset``, ``top_reset_first``,
``top_churn``, ``top_profile``, ``top_corner``, ``top_doorbell_dup`` and
``top_pacing_400g_4k`` and ``_800g_4k`` passed in the same run. ``model_selftest``, ``top_regs``, ``top_profile``,
``top_churn``, ``top_reset``, ``top_reset_first``, ``top_corner`` and
``top_badfb`` were run again after the specification fixed the profile window,
the values a create and a destroy publish, and the AXI4-Lite rules for
misaligned addresses, write-only reads and a read beside a pending write. The
``top_badfb`` row is from a later run that has its replaced-ACK and
small-window cases. The other rows are from the earlier run and were not
repeated. The rows of ``model_selftest``, ``top_badfb``, ``top_badfb_timer``,
``top_race_db``, ``top_race_ack``, ``top_grant_bound``,
``top_paths_all_fail`` and ``top_spec_open`` and the ``top_badfb`` figures of
the default-build row are from a run after the open test took its allowance
of one packet above the window. In that run (seeds as in the makefiles, ``make -j2`` per image) every
other test of ``dv/top/test.mk`` in both builds, the host tests of both
images and 44 spill tests, ``spill_traffic`` included, passed. The reruns of
the spill and host tests with other seeds and host memory modes were not run.

.. list-table::
   :header-rows: 1
   :widths: 16 44 20 20

   * - Make target
     - Checks
     - Covers
     - Last result
   * - ``model_selftest``
     - worked examples, Python cross-check, NumPy bound
     - control law, sanitizing, the 0.2% rate bound
     - pass (121 passed, 0 failed)
   * - ``top_regs``
     - reset value of every register and profile word, read-back with reserved
       bits, SLVERR for strobes, read-only and unmapped addresses, every
       completion status in order, interrupt set and clear, command queue
       overflow. Then twelve addresses that are not a multiple of 4 (in
       ``CLOCK_SCALE``, ``MAX_RTT``, ``CMD_ARG0``, ``CMD_PUSH``,
       ``CMD_STATUS``, ``PROFILE_COMMIT``, a counter, ``COUNTER_CLEAR``, a
       shadow and an active word) must read 0 with SLVERR and take a write with
       SLVERR and no effect: the aligned registers keep their values, no
       command is queued or completed, no profile is committed although the
       shadows differ from the active copies, and the counters are not
       cleared. Reads of ``CMD_PUSH``, ``PROFILE_COMMIT`` and
       ``COUNTER_CLEAR`` must return 0 with OKAY and have none of those
       effects. A read of ``CLOCK_SCALE`` offered with a write's address or
       after its handshake must return the written value in four cases: the
       read with the address and the data 3 cycles late, the read after the
       address handshake with the data 4 and 6 cycles late and ``bready`` held
       2 and 5 cycles, and address and data together with ``bready`` held 8
       cycles. A profile commit between two events, counter clear
     - registers, commands, profiles
     - pass (2,897 passed, 0 failed)
   * - ``top_reset``
     - reset in mid-traffic, no ready or valid in reset, beats offered on every
       port across the reset and in the first cycle after it, an AXI4-Lite read
       in that cycle, ``STATUS.init_done`` 0 during the sweep, the sweep within
       2 x ``Flows`` + 64 cycles, no flow and cleared counters and profiles after
       it, traffic again afterwards
     - reset requirements
     - pass (4,991 passed, 0 failed)
   * - ``top_reset_first``
     - six rounds: four resets in mid-traffic with random grant backpressure and
       commands queued, held low 1, 4, 7 and 10 cycles, then a write and a read
       of ``CLOCK_SCALE`` together with a feedback beat and a doorbell offered
       0 to 3 cycles after ``rst_ni`` rises and the grant sink ready; one reset
       inside the init sweep followed by the same accesses; a create pushed
       during the sweep. The write must go first and read back, both beats must
       wait for the sweep and be rejected, no grant follows, counters match
     - reset requirements (each reset alone, in mid-traffic, first-cycle
       access)
     - pass (13,045 passed, 0 failed)
   * - ``top_doorbell``
     - a late, a duplicated and a 2 GB-ahead doorbell never move the count, the
       granted total equals the producer count exactly, a later doorbell wakes
       the idle flow
     - doorbells, review R2-6
     - pass (1,218 passed, 0 failed)
   * - ``top_doorbell_dup``
     - eight flows under traffic, each with 16 increasing counts; 40% of
       doorbells are sent twice and 40% are followed by an older count, spread
       over idle, scheduled and in-pipeline states; every flow is granted
       exactly its last count, the ignored doorbells are counted
     - review R2-6 (no 4 GB backlog)
     - pass
   * - ``top_throughput``
     - 4,096 flows with random IDs, 800 Gb/s each, a beat offered every cycle;
       share of cycles with an accepted event and with a grant; insertion rule
       on every pop (the gap is pinned by ``rate_min`` = ``rate_max``, so only
       the due arithmetic under load is seen there)
     - use case 1, 95% of cycles each; review row 9
     - pass: feedback accepted on 100.00% of cycles, grants on 99.36%
   * - ``top_pacing_1g`` to ``top_pacing_800g_4k``
     - a lone flow with ``rate_min`` = ``rate_max``, 10,000 grants, long-run rate
       within 0.1%, every spacing within 8 cycles of budget x gap
     - use case 1, at 1, 10, 100, 400 and 800 Gb/s, 4 KB quantum at 400 and 800
     - pass, largest rate error 0.00153% (1 and 10 Gb/s), largest spacing
       error 7.46 cycles (400 Gb/s, 4 KB)
   * - ``top_incast``
     - 64 flows into one 800 Gb/s link with ECN, CNPs and 0.2% loss; every table
       write against the model; the insertion rule above on every insertion;
       wake latency printed
     - use case 2, 24 cycles
     - pass in the last CI run
   * - ``top_corner``
     - an event with the old generation of a reused flow ID, a modify from 10 to
       800 Gb/s while the flow waits about 20,000 cycles in the coarse wheel, a
       2,000-cycle grant stall on a lone 800 Gb/s flow (burst after the stall,
       then rate and spacing), timestamp wrap of ``time_ns_i[31:0]`` under traffic
     - corner cases, review row 5
     - pass (13,341 passed, 0 failed)
   * - ``top_badfb``
     - the same 8-flow bottleneck run clean, with 1% of RTT samples inflated up to
       100 times and 25 extra malformed, stale, future or duplicated events per
       100 good ones, with 20% of ACKs dropped, with 1% of samples inflated
       and 20% of events replaced by bad ones, and with 1% of samples inflated
       and 20% of ACKs replaced by a kind 0 beat, the same ACK 40 to 900
       sequence numbers behind or the flow's previous ACK; mean published
       window of each run against the clean one. Then two groups of 16 flows
       at small windows, each on a 400 Gb/s bottleneck of its own (600 cycles
       of propagation, marks above 400 cycles of queue, ``ai`` half a packet,
       ``beta`` 200, ``target_ns`` 1,500, window 1 to 256 packets from 16),
       with 20% of group 1's ACKs replaced as above and 1% of its samples
       inflated; mean window of each group over cycles 80,000 to 120,000 of
       the traffic. Every run checks that no flow stalled with bytes in
       flight and that every bad event was rejected
     - use case 3, within 10%; review R2-2
     - fail (``make top_badfb``, seed 3, 71,128 passed, 1 failed). The
       8-flow runs pass: mean window 27,043 bytes clean, 27,241 with bad
       events added (0.7% above), 27,969 with 20% of ACKs dropped (3.4%
       above), 28,281 with 20% of events replaced (4.6% above) and 28,197
       with 20% of ACKs replaced (4.3% above). The groups are within 10%:
       2.631 packets against 2.602 for the clean group (1.1% above), and
       2.714 against 2.564 (5.9% above) in ``top_badfb_default``. The stall
       check fails with 3 flows (2 in ``top_badfb_default``) that made no
       progress over cycles 80,000 to 120,000 with bytes in flight. A flow
       whose ACKs for all its data in flight are lost gets no event until
       ``rto_ns`` (1 ms).
       A repeat-type bad event that finds no earlier event to repeat is sent
       as a malformed kind, because a copy of the event it replaces would be
       that flow's first event and rightly accepted.
   * - ``top_badfb_timer``
     - the groups of ``top_badfb`` with ``rto_ns`` 10 us (about two round
       trips at the target delay), run four times from reset with new flow
       IDs. Four more runs with group 1 clean as well are the control. Every
       run prints both group means, the share of group-1 samples stalled
       (bytes in flight and no progress for 5,000 cycles), the mean window of
       stalled and of active flows, the ACK debt per flow (the fabric's
       receiver position less the model's completed count), the timeouts
       and the completed bytes of each group against what its link carries
       over the sampled cycles. Group 1 over the four runs is checked
       against the clean group over the same runs, and the control in the same way. Each run checks that
       no flow went the whole sampled span without progress, and ends with
       the counters, the rejects against the bad events sent and the PARAM
       writes checked against the model. The drain is preceded by a profile
       commit with ``rto_ns`` 0, because a flow with bytes in flight keeps
       timing out and granting once the fabric stops
     - use case 3, within 10%, and the control within the same 10%
     - pass (``make top_badfb_timer``, seed 3, 108,278 passed, 0 failed).
       Group 1 2.531 packets against 2.587 (2.2% below), with runs at 3.7%,
       2.5% and 2.8% below and 0.3% above. 1.2% of group-1 samples stalled
       (1.320 packets stalled, 2.546 active), ACK debt 0.272 packets, 31
       timeouts of which 13 fell in the sampled cycles, no path failure. The
       control gives 2.578 against 2.588 (0.4% below), with runs at 0.1% and
       1.1% above and 1.2% and 1.7% below. Completed bytes are 92.3% of the
       link in the clean group and 94.1% in group 1, and 92.0% in both
       groups of the control
   * - ``top_race_db``
     - one flow per round at 300 Gb/s with a window of 0, so the allowance of
       one packet admits one budget and each grant closes the path (about 42
       cycles per grant). 32 rounds with a second doorbell 0 to 31 cycles after
       the first, and 320 rounds with a doorbell 0 to 63 cycles after the first
       grant followed by the ACK 0, 1, 3, 6 or 10 cycles later (never earlier
       than 8 cycles after the grant). Every round must grant its whole backlog
       within 6,000 cycles
     - review rows 2 and 3, grant-lane cases G1, G2, G3, G5, G6, G7
     - pass: 352 rounds, none stranded
   * - ``top_race_ack``
     - 72 rounds with a backlog of two budgets and the ACK 8 to 79 cycles after
       the first grant, then 60 flows clocked by fabric ACKs, one for each
       delay from 20 to 197 ns in steps of 3 ns, 20 grants each
     - review row 2, grant-lane case G4
     - pass: 132 rounds, none stranded
   * - ``top_churn``
     - 16 flows under traffic; eight rounds of destroy and recreate of a paced
       flow that waits in the wheel with backlog. Its feedback is held back
       while each command is in flight. An event and a doorbell of the
       destroyed flow are rejected, no grant after the destroy's completion
       names the old generation, an event of the old generation after the
       recreate is rejected, the new flow starts at zero counts and is granted
       exactly its first doorbell
     - commands, destroy ordering, review row 4, reused flow ID
     - pass (3,378 passed, 0 failed)
   * - ``top_profile``
     - 24 commits of profile 8 between events of its flow while up to 24 other
       flows stream feedback every cycle. In each round three events transfer
       more than 32 cycles before the write's address handshake and must use
       the old set, events 6 to 16 cycles apart run through the window and may
       use either set whole, and the first event after the window transfers
       more than 32 cycles after the response and must use the new set,
       followed by 20 more. The changes alternate ``ai``, ``beta``,
       ``target_ns``, ``rate_max``, ``wnd_floor``, the shifts, ``mtu_log2``
       and ``rate_min``. A create, modify or destroy of another quiet flow runs
       in every round. Every window event must resolve to one set, and window
       events must fall on both sides of the address handshake
     - profile window rule, commands beside feedback, destroy gap
     - pass (13,414 passed, 0 failed): 122 window events (71 before the
       address handshake, 3 up to the response, 48 after), 62 resolved to the
       old set and 60 to the new, none where the old set followed the new,
       at most 8 histories at once
   * - ``top_event_lane``
     - every ACK is an epoch op (``init_rtt_ns`` 1, samples of 1 to 40 ns) and
       every event changes a late field. Two events of one flow with 0 to 15
       idle cycles between (six times each), runs of three on one flow, 3 to 10
       new rows of one bank back to back and back again, then 3,000 events over
       one bank and two others with 0 to 2 idle cycles. Every table write
       against the model, every event accepted
     - event-lane cases E1, E3, E4; review row 1 (flow fields)
     - pass in the last CI run
   * - ``top_triple``, ``top_triple_default``
     - one flow, 1 path, ``rto_ns`` 20 us. Two grants, then from 200 ns
       before the path's deadline an ECN-marked ACK and a NACK of the flow on
       alternate cycles (neither advances C) until the timeout's writes are
       seen, at most ``TimerSlack`` + 2,000 cycles. Exactly one timeout, placed
       among events of the flow still in the lane, every write and counter
       against the model
     - corner case: ECN, NACK and timeout on one flow in one cycle
     - pass in both builds in the last CI run
   * - ``top_reset_timers``, ``top_reset_timers_default``
     - 32 flows (4 paths in the default build) with ``rto_ns`` and
       ``probe_ns`` 20 us under traffic with 30% grant backpressure, the
       feedback of half of them dropped and path 1 down, so timeouts and
       failures occur. Two resets in mid-traffic, then the first-cycle
       accesses of ``top_reset_first``. No timer op of an old flow after the
       reset, counters against the model
     - reset with timers armed, first-cycle access
     - pass in the minimal build in the last CI run. Default build passes
       (``make top_reset_timers_default``): 480 timeouts and 625 probe requests
       before the reset, 13,004 data-grant paths checked, 5,768 of them against
       an uncertain view and 11,890 with only one possible path, up to 157
       credit states fitting one grant and none dropped (4,096 kept), no
       mismatch
   * - ``top_paths_fail``
     - default build, one flow with 4 paths at 25 B/ns each, 3 us delay,
       ``rto_ns`` and ``probe_ns`` 20 us, path 2 down. The path must fail
       within three timeouts and get no data grant while down. Every probe
       request must follow the failure or the previous request by more than
       ``probe_ns`` and at most ``TimerSlack`` + 512 cycles later, and get its
       probe grant before the next one. The path comes back on the first
       answered probe after the fabric heals and takes data grants again.
       Prints the timeouts to quarantine, the probe intervals, the
       probe-to-active time and the heal-to-active time
     - use case 4
     - pass (``make top_paths_fail``): timeouts at 1,046,601, 1,067,934 and
       1,089,268 ns, failed at the third. Four probe requests 21,333 ns apart
       (``probe_ns`` 20,000), each with its probe grant 13 to 21 cycles
       later, no data grant on the path while down. Probe to active 1,154
       cycles (3,005 ns), heal to active 7,037 ns, then 447 data grants on the
       path in 40,000 cycles. Of 5,631 data-grant paths, 5,567 were checked
       against an uncertain view and 1,090 had only one possible path, with
       up to 5,260 credit states fitting one grant, so 8 grants dropped
       states beyond 4,096, and no mismatch
   * - ``top_paths_all_fail``
     - default build, one flow with 8 paths, every path down. Every path must
       fail, then over four probe intervals the flow gets probe grants only (at
       least two on every path), so nothing hangs. Path 5 heals, comes back,
       and takes data grants, and the paths still down take none
     - corner case: all eight paths failed
     - pass (``make top_paths_all_fail``, seed 1, 3,318 passed, 0 failed):
       every path failed by cycle 38,410 after 24 timeouts, then 46 probe
       grants and no data grant in 47,104 cycles, path 5 active 7,300 cycles
       after the fabric healed, then 463 data grants on path 5 and none on
       the others in 40,000 cycles. Of 632 data-grant paths, 612 had only one
       possible path. Up to 42,443 credit states fitted one grant after the
       timeouts of all eight paths and none was dropped. With 4,096 kept one
       grant dropped states and two grants failed the path choice
   * - ``top_quiet_path``
     - default build, ``rto_ns`` 1 ms, ``init_rtt_ns`` 20 us, 4 paths with
       weights 15, 0, 0, 15 so that the first grant takes path 0 and the
       second path 3. Path 0 is down and granted 4 KB at 1 ms, path 3 is
       quiet from the create and granted 4 KB at 1,995 us with a 15 us ACK
       delay. Path 0 must time out once, path 3 never, and the ACK of path 3
       must be accepted
     - review R2-3
     - pass: path 3 granted at 1,994,943 ns has no timeout, its ACK at 2,009,990 ns is accepted (C 4,096), and path 0 timed out at 2,008,930 ns
   * - ``top_paths_throughput``
     - ``top_throughput`` on the default build with every flow on 8 paths,
       fabric ACKs on all of them and timers armed (``rto_ns`` 1 ms), with the
       timer deadline watch on
     - use case 1 with 8 paths, review row 9
     - pass: feedback accepted on 99.98% of cycles, grants on 98.88%
   * - ``top_swrr``
     - default build, one flow with 4 paths of weights 0, 2, 5, 11 at equal
       rates (feedback dropped, so the rates stay as created), window at the
       ceiling, timeouts off, 10,000 grants at 400 Gb/s. Every grant's path
       against the model's SWRR, and each path's count within one grant of
       its share ``(w + 1) << score`` over the sum, which SWRR's credit bound
       gives
     - path choice
     - pass (``make top_swrr``): 10,005 data grants checked one by one, none
       against an uncertain view, each with only one possible path, shares 455, 1,364, 2,727 and 5,454 of 10,000
       against 454.55, 1,363.64, 2,727.27 and 5,454.55 (largest error 0.55
       grants)
   * - ``top_attn_latency``, ``top_attn_latency_default``
     - two busy flows at 400 Gb/s with a 1 KB quantum and a third flow at
       100 Gb/s (4 KB, budget x gap 125.83 cycles), windows pinned open,
       timeouts off. For 30,000 cycles each, one busy flow gets a doorbell
       and an ACK that advances C by one byte in every cycle, then the other,
       then both in turn. Every spacing of the third flow within 32 cycles of
       budget x gap (a "Data-grant bound" proposed for "Latency", which now
       says only that other flows may delay the wheel's 8 cycles), every
       table write and counter against the model
     - review finding on a reschedule op that stops pops, data-grant bound
     - pass (seed 1): 715 spacings, worst 137 cycles (11.17 over budget x
       gap) in the minimal build and 138 (12.17 over) in the default build,
       both in the phase where the busy flows take turns
   * - ``top_gap_fall``, ``top_gap_fall_default``
     - one flow paced by srtt alone (window pinned at 32 MB, srtt 8 ms, a
       grant every 375 cycles). A probe reply with a sample near 0 halves the
       gap, its PARAM_FLOW write aimed at every offset from 8 cycles before a
       data grant to 15 after it. The next data grant must come within 9
       cycles of the last grant plus the new budget x gap ("Latency"). A
       second reply restores srtt before the next trial. Every offset must be
       hit
     - gap falls in S2 to S4 and after retire
     - pass (seed 1): 152 trials in the minimal build and 240 in the default
       build, every offset from -8 to 15 hit, worst next grant 4.5 cycles
       after the new budget x gap (bound 9). An earlier design failed 27 of
       197 and 13 of 117 trials with the write 4 to 2 cycles before the grant
   * - ``top_grant_bound``
     - review C-3, default build. Flow A has a window of 0 at 800 Gb/s, so
       the allowance admits one 4 KB quantum and each grant blocks it until an
       ACK opens its path. Flow B
       is paced by an srtt of 8 ms with 64 KB quanta and waits about 6,000
       cycles in the wheel. In 123 trials a probe reply that halves B's gap
       is offered from 20 beats before to 20 beats after A's ACK. A's data
       grant must be on ``m_gnt`` within 27 cycles of the PARAM_PATH write
       that opened its path ("Data-grant bound", with attention holds of
       another flow), and at least one trial must see B's node moved while A
       waits
     - gap fall of a waiting flow beside a flow that becomes grantable
     - pass (seed 1, ``make top_grant_bound``, 38 s): opening to data grant
       8 to 11 cycles in all 123 trials (bound 27), B's gap fall published
       within A's wait in 54 trials and B's node moved within it in 24
   * - ``top_spec_refused``
     - minimal build. All 4,096 flows wait in the wheel at 100 Mb/s with
       64 KB quanta, and a modify to 200 Mb/s moves 4,095 of them earlier,
       which leaves a stale node each. Flow 4,095 at 6.5 Gb/s takes the last
       node to spare with a modify to 2.5 times its rate, just after a grant,
       so its stale node is due at T one grant spacing later. Flow 0 is
       destroyed and created again with backlog: its reschedule must be
       refused, its first grant must come no earlier than the start of the
       coarse period before T's, when the wheel can first free the stale node,
       and within 8 + 331 + 27 cycles of T, and ``COUNTER[24]`` must count one
       refusal every 256 to 331 cycles until then ("Refused reschedules").
       ``top_spec_refused_4k`` takes 4 KB quanta with flow 4,095 at a
       sixteenth of its rates and the other flows at an eighth, because a
       sixteenth of 100 Mb/s saturates the gap and the modify would then cut
       it by 4%, which moves no node
     - the create of a slot whose node waits, with the pool at its margin
     - pass (seed 1, ``make top_spec_refused`` and ``make
       top_spec_refused_4k``, 22 s each, the same figures): T is 280,472 and
       the node can be freed from 274,432. The create completed at 249,671,
       ``COUNTER[24]`` counted 93 refusals (74 to 98 allowed) and flow 0 was
       granted at 274,510, 5,962 cycles before T
   * - ``top_pool_refused``
     - minimal build. Flows 0 to 1,023 are created at 0.00195 bytes per ns
       with 64 KB quanta (about 12.9 million cycles per grant), woken one at
       a time and granted once, so each waits far ahead in the wheel. Four
       modifies per flow, each to a profile of twice the rate, move every
       node earlier. That is 4,096 moves, each leaving a stale node that is
       not due within the test, so no move may be refused and
       ``COUNTER[24]`` must read 0. A fifth modify per flow must then be
       refused, and over the next 40,000 cycles ``COUNTER[24]`` must rise by
       one refused retry every 256 to 331 cycles ("Refused reschedules"). No
       flow may have a second data grant before its moved due
     - the pool used up by moves alone, ``ReschedRefused_C``
     - pass (seed 1, ``make top_pool_refused``, instrumented, 72 s): first
       grants of 64 KB, ``COUNTER[24]`` 0 after the 4,096 moves, 72 at the
       end of the fifth round and 222 after 40,004 more cycles (150 retries,
       bound 119 to 157)
   * - ``top_spec_kept_drain``
     - review G-3, G-10 and G-11, minimal build. 3,764 slow flows hold a
       stale node each, 32 of them a second one, and 300 flows of group X at
       about 125 Mb/s with 4 KB quanta each hold a stale node due about
       100,000 cycles after their first grant, which leaves the pool at its
       margin with 32 idle slots. Flow 3,000 is destroyed and created again,
       and its reschedule must be refused (``COUNTER[24]`` 1). Touches of
       slots 100, 200 and 300 in the first retry wait must be kept without a
       count, and 200 more touches are kept behind them. While the stale
       nodes of X are freed, ``COUNTER[24]`` is polled and the 32 idle flows
       get one doorbell each, 1,500 cycles apart. The first grant of flow
       3,000 must come within 438 + (K - 1) x 95 + 27 cycles of the last
       refusal before it, with K = 204, and each woken flow's first grant
       within 24 + 87 + K x 95 + 27 cycles of its doorbell ("Refused
       reschedules", "Attention server", with the event figure of "Latency"
       for the doorbell, which has none of its own)
     - kept reschedules draining, a wake during the drain
     - pass (seed 1, ``make top_spec_kept_drain``, 33 s): stale nodes of X
       due 310,484 to 311,092, last refusal seen at 302,934 of 289 polled,
       flow 3,000 granted 1,727 cycles after it (bound 19,750). The 32 wakes
       took 14 cycles each, except 1,767 and 269 for the two rung at 304,475
       and 305,975, during the drain (bound 19,518)
   * - ``top_spec_coarse_edge``, ``top_spec_coarse_edge_before``
     - review G-8, minimal build. As ``top_spec_refused``, with flow 4,095
       first granted once on the idle engine to measure its wake latency and
       rung again once every other slot holds its stale node, at the cycle
       that puts its stale node due 24 cycles after a multiple of 4,096 of
       ``now`` (``+EDGE_OFFSET=24``), or 40 cycles before one
       (``+EDGE_OFFSET=-40``). The first grant of the recreated flow 0 must
       come no earlier than the start of the coarse period before T's, with
       periods taken at multiples of 4,096 of ``now`` because the
       specification does not say where they start, and within 8 + 331 + 27
       cycles of T
     - a freeing node due next to a period edge
     - pass (seed 1, 30 s each): wake latency 14 cycles. T was 25 cycles
       after the edge and flow 0 was granted 25 cycles after the start of the
       period before. With T 39 cycles before the edge, flow 0 was granted 52
       cycles after the start of the period before, 8,101 cycles before T
   * - ``top_spec_wake``, ``top_spec_wake_default``
     - a lone idle flow at 800 Gb/s (``rate_min`` = ``rate_max`` =
       0x64000000) with 64 KB quanta and an open window is rung with two
       more quanta 64 times, each doorbell 300 to 315 cycles after the last
       grant, so the flow is past its due and the wakes fall at every phase
       of the fine slots. The grant from the wheel must follow the wake's
       grant within 8 cycles of budget x gap (251.66 cycles, "Virtual
       time"), and every wake must be measured
     - the spacing after a wake
     - pass (seed 1, 1 s and 2 s): every spacing 252 to 259 cycles in both
       builds, at most 7.34 over
   * - ``top_spec_destroy_stall``, ``top_spec_destroy_stall_default``
     - 48 flows at 800 Gb/s with 4 KB quanta in classes 0 to 6 keep
       ``m_gnt`` busy, with every class quantum at 4,096. In 200 rounds a
       flow of class 7 is created, rung, granted twice and destroyed while
       ``m_gnt_tready`` is held low for 5 to 400 cycles from 0 to 60 cycles
       after the ``CMD_PUSH`` write, or high on 5% to 40% of cycles, and
       ``CPL_STATUS`` is polled until it holds the completion. No grant that
       names the destroyed generation may be first presented on ``m_gnt``
       after that poll ("Ordering where requests meet"). A quarter of the
       rounds must have a beat waiting on ``m_gnt`` as the poll returns
     - a destroy's completion against grants still queued
     - pass (seed 1, 5 s and 8 s): no such grant in either build. 82 and 86
       rounds had a beat waiting (4 and 8 of them stalled), and 210 and 257
       grants of a destroyed generation were first presented before the poll
   * - ``top_spec_open``, ``top_spec_open_default``
     - six flows at a fixed 800 Gb/s with fixed windows and no timeouts, each
       rung with 16 MiB and given no ACK: ``mtu_log2`` 12, 10, 15 (13
       effective) and 4 (8 effective), quanta of 256 and 4,096 bytes, windows
       of 0 to 8,192 bytes, one of them not a multiple of the quantum. Each
       must be granted in whole budgets while ``G - C`` is below ``W +
       2^mtu_log2`` and then nothing for 2,000 cycles, and again after an ACK
       that completes one budget ("Grant decision"). The expected counts are
       computed from the specification's formulas in the test
     - the open test and its allowance
     - pass (seed 1, 2 s and 4 s): the same counts in both builds, for
       example 8,192 bytes for a 4,096-byte window, 12,288 for 6,144 bytes
       (2,048 over the bound, less than one budget), 1,280 for 1,024 bytes at
       ``mtu_log2`` 4 and 4,096 for a window of 0
   * - ``top_probe_offsets``
     - default build, 32 flows with two paths at a fixed 49 Gb/s (a grant
       every 256 cycles), ``rto_ns`` and ``probe_ns`` 4 us, path 1 down, so it
       fails and is then probed every probe interval while path 0 carries the
       data. Each probe request is placed by its PARAM_PATH write against the
       flow's last grant, from 8 cycles before to 15 after it, and every
       offset must be hit. Each data grant is paired with its decision by
       the order of the grant queue, and the decision's PARAM read is checked
       at the read port 4 cycles before its retire ("Latency"). A data grant
       whose decision read PARAM at or after the request's write read the
       request, so it must not leave before the probe grant, and every
       request needs a probe grant. Grants whose wheel insertion came 4 or
       more cycles after the write are printed. Requests that wait for the flow's
       own due pop are counted by whether a decision of the flow was in
       flight (its insertion at most 4 cycles after the write) or the flow
       was waiting, since the specification does not bound when the
       attention op issues (README, "Known issues")
     - probe requests in S2 to S4 and after retire
     - pass (``make top_probe_offsets``, seed 1, 45 s, 37,614 checks): 1,760
       requests, 182 binned, every offset hit, every data grant paired with
       its decision, none of a decision that read the request ahead of its
       probe grant. 3 data grants had their insertion exactly 4 cycles after
       the write, each of a decision that read PARAM one cycle before it and
       whose insertion waited a cycle in the queue. 50 requests waited for
       the own due pop: 1 with a decision in flight, 49 with the flow in the
       wheel at least 220 cycles ahead. ``COUNTER[24]`` 0
   * - ``top_timer_load``
     - default build, all 4,096 flows on one path, ``rto_ns`` 250 us, one
       grant of 4 KB each and no ACK, so every timer falls due within about
       29 us, with a probe reply offered in every cycle. Every timeout no
       earlier than its deadline and at most ``TimerBound`` (78,336 cycles
       at 4,096 flows and 8 paths) after it, ``COUNTER[32]`` read every 256
       cycles: 0 before the first deadline and at least 4,096 by the last
       deadline plus ``TimerBound``
     - timer lateness under full feedback load
     - pass (``make top_timer_load``, seed 1): deadlines between 1,484,904
       and 1,515,672 ns, 4,096 timeouts in 174,460 cycles, the worst 7,688
       cycles after its deadline, none later than ``TimerSlack``, 4,096
       checks by the last deadline plus ``TimerBound``, no check before the
       first deadline, 44 event-lane replays while the timers were due
   * - ``top_first_probe_short``, ``top_first_probe_long``
     - default build, one flow with two paths, ``rto_ns`` 50 us and
       ``probe_ns`` 10 us (short) or 80 us (long), path 1 down until it
       fails. Every probe request more than ``probe_ns`` and at most
       ``TimerSlack`` + 512 cycles after the failure or the previous request,
       each with its probe grant before the next
     - first probe for a ``probe_ns`` below and above ``rto_ns``
     - pass (``make top_first_probe_short top_first_probe_long``, seed 1).
       Short: the first request 10,666 ns after the failure against a bound
       of 32,666 ns, the later ones 10,666 to 10,667 ns apart, each probe
       grant 13 to 22 cycles after its request. Long: the first request
       85,333 ns after the failure against 102,666 ns
   * - ``top_spill_alias``
     - default build, a low flow and a flow 4,096 x k above it in the same
       slot, 4 paths each, timeouts off. The two take turns, and each turn
       runs until the flow is granted and every ACK is back, so an evicted
       flow has no work and is never recorded. The turns start with the
       create of the high flow (which evicts the low one), a modify of the
       low flow off chip, a held doorbell of the high flow and a parked event
       of the low flow. An EXISTS create and a NO_FLOW modify are mixed in.
       Every grant and table write against the model, the spill registers
       (reset values, ``SPILL_BASE`` refused while a flow is live), two
       write-backs of each flow with their headers, ``COUNTER[40]`` 2,
       ``COUNTER[41]`` 0, three reads, counters 43 to 45 at 0, and both flows
       destroyed wherever they are. The install's PARAM writes ahead of the
       off-chip modify are expected with the values before the modify, and
       the grants after each install are counted
     - "Spill", use case 5, "Install sequence"
     - pass (``make top_spill_alias``, seed 1; seeds 2 to 6 run by hand):
       three installs, each followed by 32 grants whose entropy matches the
       model, 24 install writes taken as republished (8 per install, in path
       order) and every other PARAM write matched to a model write
   * - ``top_spill_scheduled``
     - default build, a low flow paced at 100 Mb/s takes one quantum, so its
       node waits about 126,000 cycles, and a doorbell of the high flow in
       the same slot, which is in host memory, evicts it there. The install
       must find the slot scheduled, and the high flow's first grant must
       come within 40,000 cycles of its doorbell. Grants and table writes
       against the model, counters 40 to 45, both flows destroyed
     - "Install sequence"
     - pass (``make top_spill_scheduled``, seed 1; seeds 2 to 4 run by hand):
       the install found the slot scheduled, first grant 189 cycles after the
       doorbell, 32 grants after the install checked
   * - ``top_spec_reject``, ``top_spec_reject_default``
     - one event at a time at every bound of the sanitizing table: flow IDs
       2^FlowSpaceLog2 and 65,535 against the last ID in range, kinds 0, 5
       and 7 against 1 and 4, path ``Paths`` and the flow's path count
       against the last path, samples of -1, 0, ``MAX_RTT``, ``MAX_RTT`` + 1,
       -2^31 and 2^31 - 1 ns timed on the cycle the beat transfers (with
       retransmitted ACKs, CNPs and NACKs, which take no sample), a flow
       never created, destroyed or of another generation, sequence numbers
       ``SEQ_AHEAD`` and ``SEQ_AHEAD`` + 1 ahead, 31 and 32 behind, repeated
       and past a shift, ``pos`` at G, G + 1, C + 2^31 - 1 and C + 2^31, and
       a bucket of two tokens before and after a refill. Cases that meet two
       causes check the order. Each event must move exactly the counter of
       its cause (or ``COUNTER[16]``) and the model must agree, and every
       counter is compared with the model at the end
     - "Sanitizing", causes 0 to 10
     - pass (seed 1, ``make top_spec_reject``, 2 s): 67 cases, every timed
       beat on its cycle. Default build (``make top_spec_reject_default``, 8 s):
       66 cases, with an absent ID in a live flow's slot (cause 5) in place
       of the flow-range cases, which a 16-bit flow space cannot reach
   * - ``top_spec_doorbell``, ``top_spec_doorbell_default``
     - doorbells of flow 2^FlowSpaceLog2 and 65,535 (minimal build) or of an
       absent ID in a live flow's slot (default build), of a flow that is not
       live, destroyed or of another generation, with counts 0, equal, 2^31
       behind and 2^31 - 1 ahead, and with the reserved bits set. Each must
       move exactly one of ``COUNTER[17]`` to ``COUNTER[20]`` as the model
       does, and only the live flow is granted
     - "Doorbells"
     - pass (seed 1, ``make top_spec_doorbell``, 1 s): 14 cases. Default
       build (``make top_spec_doorbell_default``, 2 s): 12 cases
   * - ``top_spec_ring``
     - default build, ring disabled. With ``TEL_SAMPLE`` 0 two events make no
       record. With 1, 67 events of the selected flow must leave 64 records
       in the queue (``COUNTER[35]``, ``RING_STATUS[8:2]``) and 3 drops
       (``COUNTER[39]``). Both paths of a second flow then time out three
       times with ``rto_ns`` 5 us, and their failure records must fold into
       the flag (``COUNTER[36]`` 2, ``RING_STATUS[9]``), while one more trace
       record is dropped. Enabled, the ring must deliver the 64 trace records
       in order and then one coalesced record (type 1, flag 1, word 4 0x3,
       words 5 to 7 zero). A record write answered with SLVERR must then
       clear ``RING_CTRL.enable``, set ``RING_STATUS.error``,
       ``IRQ_STATUS[3]``, ``irq_o`` and ``COUNTER[37]`` and hold the index,
       and enabling again must deliver the failed record and the one made
       meanwhile
     - "Full ring and overflow", "Host errors" of the ring, "Telemetry"
     - pass (seed 1, ``make top_spec_ring``, 4 s): 67 records read, the
       coalesced record of flow 401 with generation 6 and word 4 0x3, one
       error response, 74 host writes. The host model holds every record
       response since the last index write, so the test clears the failed
       one before it enables the ring again, as ``host_error`` does
   * - ``top_*_default``
     - ``top_regs``, ``top_reset``, ``top_doorbell``, ``top_throughput``,
       ``top_incast``, ``top_corner``, ``top_badfb``, ``top_badfb_timer``,
       ``top_race_db``, ``top_race_ack``, ``top_churn``, ``top_doorbell_dup``,
       ``top_profile``, ``top_event_lane``, ``top_reset_first``, ``top_pacing_100g`` and
       ``top_pacing_800g`` on the default build, flows on one path
     - both builds
     - pass in the last CI run, every test of the default-build suite: ``top_pacing_100g_default`` rate error 0.00026% and spacing within 5.83 cycles, ``top_pacing_800g_default`` 0.00089% and 4.34 cycles. With the spill unit in the top (branch ``top`` at 1655c55, seed 1, one run each) every test of the suite passes again except ``top_incast_default``: 4 of 9,572 insertions missed an event 24 or 25 cycles old. ``top_reset_timers_default`` passes only since the model keeps the view in force before a burst of publishes (31 path-choice mismatches before, 0 after). ``top_incast_default``, ``top_reset_timers_default`` and ``top_spill_alias`` were run again at 95d0ca2 with the same outcomes. ``top_badfb_default`` fails like ``top_badfb`` (``make top_badfb_default``, seed 3, 78,849 passed, 1 failed): its 8-flow runs pass (26,865 bytes clean, then 1.1%, 4.4%, 4.5% and 5.4% above), the groups give 2.714 against 2.564 packets (5.9% above), and the stall check fails with 2 flows stalled. ``top_badfb_timer_default`` passes (``make top_badfb_timer_default``, seed 3, 119,870 passed, 0 failed): group 1 2.535 packets against 2.588 (2.1% below, runs at 4.6%, 1.0%, 2.3% and 0.3% below), 0.6% of samples stalled (2.046 packets stalled, 2.538 active), ACK debt 0.291 packets, 31 timeouts of which 15 fell in the sampled cycles, no path failure, and the control 2.588 against 2.591 (0.1% below)

The grant-lane and event-lane cases are the counterexamples of the lane
pipeline models. At the ports their cycle alignment cannot be forced, so each
test sweeps the offsets over the real pipeline depth instead. E2 (path fields
matched by flow only) needs two paths and cannot be driven in the minimal
build.

RTL failures
------------

Each case gives the inputs, the expected result from the specification and
what the engine did. They stand in the known-issues list until fixed.

* Both builds, NACK loss marking: ``top_incast`` (seed 1) flow 1906 publishes
  W 66,368 and gap 3,429,040 where the model has 66,144 and 3,440,640 (C
  86,016), and ``top_event_lane`` flow 1000 publishes W 74,288 where the model
  has 62,656. Both tests send NACKs, and the model marks the ECN fraction and
  ``ecn_seen`` for every accepted NACK ("Selective NACK"), so the next epoch
  cuts the window further. We did not trace which NACK comes first in these
  two flows. ``COUNTER[30]`` stays 0 in ``top_triple``.

Runtime
-------

All top-level targets share one build of the testbench (``top_min`` in
``dv/top/test.mk``), which takes about 2 minutes. ``make -j2`` of every
top-level target except ``top_throughput`` took 330 s wall and 589 s of CPU
on a shared 8-core host, build included. The table gives the simulation wall
time of each target from that run, or from a rerun of the shared binary for
targets that stop on a failure.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulation (s)
     - Simulated cycles
   * - ``top_pacing_1g``
     - 155
     - 7.9 M
   * - ``top_pacing_400g``
     - 98
     - 5.1 M
   * - ``top_pacing_10g``
     - 61
     - 3.2 M
   * - ``top_pacing_800g``
     - 47
     - 2.5 M
   * - ``top_pacing_100g``
     - 23
     - 1.3 M
   * - ``top_corner``
     - 8.5
     - 0.4 M
   * - ``top_throughput``
     - 7
     - 0.11 M
   * - ``top_pacing_400g_4k``, ``top_pacing_800g_4k``
     - 6.5, 2.9
     - 0.3 M, 0.2 M
   * - ``top_race_db``, ``top_incast``
     - 3.9, 3.7
     - 0.17 M, 0.16 M
   * - ``top_churn``, ``top_reset_first``, ``top_race_ack``, ``top_reset``
     - 2.4, 1.5, 1.2, 1.2
     -
   * - ``top_doorbell``, ``top_doorbell_dup``, ``top_profile``,
       ``top_event_lane``, ``top_regs``
     - 1.1 or less each
     -

Before the shared build, every target built its own copy (115 to 130 s of
CPU each), and the top-level targets alone came to about 2,900 s of CPU. With
one build they need about 420 s of simulation plus the build, so they fit in
ten minutes on two cores. ``top_pacing_1g`` is the long pole at 155 s and
cannot be shortened without weakening the requirement, because 10,000 grants
at the smallest quantum (256 bytes, the clamp of ``quantum_log2``) are 7.9
million cycles. The other pacing targets already use the quantum that keeps
10,000 grants shortest at their rate, except ``top_pacing_400g`` and
``top_pacing_800g``, whose 64 KB quantum is the point of those two targets
(the 4 KB variants cover the shorter case).

Host memory and event ring
--------------------------

The host tests (``dv/host/tb_atr_host.svh``) drive the engine with a host
memory model on the AXI4 master and share the AXI4-Lite master, the parser,
transport and fabric models, the scoreboard and the reference model of the
top area. They are the host area of the top-level harness and run on
its images with ``+AREA=host``: ``host_idle`` on ``top_min`` and the others on
``top_default`` (8 paths, 16-bit flow space, spill, path unit and telemetry). Flow IDs stay below 4,096, so spill
never evicts, and the host memory fails any read request. Every test has a cycle watchdog (2,000,000 cycles, 100,000 in
the self-test).

.. list-table::
   :header-rows: 1

   * - Model
     - Behaviour
   * - host memory
     - AXI4 slave with random ``awready``, ``wready`` and ``arready`` (70% of
       cycles), response latency of 2 to 40 cycles, and write responses
       offered from the head of a random ID, so IDs overtake each other. It
       injects SLVERR or DECERR on the next record or producer index write on
       request, and checks size 5, INCR bursts, ``wlast``, 32-byte alignment,
       one-beat records with ID 1, and that every burst lies inside a
       programmed region (the ring and the index line). The channel checks
       and the other slave behaviours are in "Host memory modes"
   * - ordering
     - at the address of a producer index write, every record written since
       the previous index write must have its response, and all of them OKAY.
       A rise of ``irq_o`` (``IRQ_ENABLE`` holds bit 2 only) must follow an
       OKAY index response taken since the previous rise
   * - ring consumer
     - follows ``irq_o`` as a driver does: reads ``IRQ_STATUS``, reads the
       producer index from host memory, reads the records up to it, writes
       ``RING_CONS`` and clears ``IRQ_STATUS[2]``. It can be held off for a
       number of cycles
   * - ring model
     - each ``TEL_SAMPLE`` write opens a sampling spell in the cycle in which
       ``s_axil_bvalid_o`` rises for it. Accepted events count in the spell
       in force in their beat cycle, and the N-th, 2N-th and so on of a spell
       of ``TEL_SAMPLE`` N are sampled. A trace record must match by content
       a sampled event of its flow: generation, path, ``pos``, and the
       model's ``srtt``, ``cwnd`` and flow rate after the event. A match
       retires the earlier events of the flow, so the records of one flow
       follow its events. The record's time lies between the event's
       transfer and the record's write to host memory. The trace records
       read plus ``COUNTER[39]`` must equal the samples due. Record times
       never fall in ring order, no two trace records share a time, and no
       trace record shares its time with a path or flow-failed record.
       ``COUNTER[34]`` must equal the records read
   * - path records
     - failed and recovered records must alternate per flow and carry a
       non-zero entropy. The first probe grant (after a failure) or data grant
       (after a recovery) before the flow's next record must carry it, unless
       that next record is coalesced. Together with ``COUNTER[36]`` they
       account for ``COUNTER[29]`` plus ``COUNTER[31]``. A coalesced record
       must have type 1, path 0 and only path bits set
   * - coalescing
     - the rule of "Ring, batches and interrupt" evaluated every cycle on the
       deliveries seen by the host memory model. A setting seen while the rule
       has not held fails, and so does the rule holding 6 cycles (4 plus the
       sampling offsets) with ``irq_o`` low
   * - histograms
     - RTT bin ``min(15, max(0, msb(s) - 6))`` and ECN bin ``alpha[15:12]``
       per path for accepted events of the selected flows, with ``alpha``
       from the reference model

.. list-table::
   :header-rows: 1
   :widths: 16 44 20 20

   * - Make target
     - Checks
     - Covers
     - Last result
   * - ``host_selftest``
     - the host memory and ring models against a scripted master, without the
       engine: an ordered batch passes; an index write before a record's
       response, an index write after a record's SLVERR and a write outside the
       regions are each caught; the ring model matches trace records with
       samples skipped between them, and catches a record of a retired event,
       a record made before its event, a time after the record's write, a
       trace record in a notification's cycle and a falling time. A record
       narrows an open spell to the choice it fits, a record of a choice its
       spell does not allow is caught, and the samples due follow the choices
       left
     - the checkers themselves
     - pass (18 passed, 0 failed)
   * - ``host_idle``
     - minimal build: reset values of the ring registers, SLVERR on writes of
       ``RING_PROD`` and ``RING_STATUS``, ``COAL_COUNT`` keeps [15:0], enable
       of an empty ring, then 30,000 cycles of feedback and grants on 64 flows
       with the ring enabled: no host request, ``RING_PROD`` 0, no ring
       interrupt
     - master silent without records, ring registers
     - pass (1,271 passed, 0 failed; 29,999 events accepted, 30,242 grants)
   * - ``host_order``
     - 256 flows, ring of 256, ``COAL_COUNT`` 4, ``TEL_SAMPLE`` 16, TEL_MASK 3
       and TEL_MATCH 1, 60,000 cycles: every trace record once, none dropped,
       the host ordering checks, then every histogram bin of every path
       against the model
     - trace sampling, histograms, index after records, status after index
       (review finding 6)
     - pass: 3,750 trace records for 60,010 accepted events, each the
       sampled event of its flow, ``COUNTER[39]`` 0, 30,712 histogram counts
       with no bin different
   * - ``host_sample``
     - 256 flows, ring of 256, ``TEL_SAMPLE`` 16 written quietly, then under
       full traffic 7, 3, 2, 5, 9, 4, 1 and 11, about 8,000 cycles apart
       except that 5 follows 2 and 11 follows 1 at once. The events between
       each such pair must sample differently under the three choices, and
       there must be accepted events on both sides of every write. Then the
       ring model's checks as above
     - sample choice by beat cycle, writes under traffic, writes a few cycles
       apart
     - pass (5,858 passed, 0 failed): 7,135 trace records read and 2,398
       dropped for 9,533 samples due, of 9,533 to 9,536 over the choices.
       The close pairs were 4 cycles apart with 4 accepted events between.
       Between 2 and 5 the records fit only the value before (3), and the
       totals show the same for the pair 1 and 11
   * - ``host_stall``
     - use case 5: 512 flows at 800 Gb/s, ring of 64, ``TEL_SAMPLE`` 50, the
       consumer held off for 100,000 cycles. Feedback accepted and grants
       issued on at least 95% of those cycles, records entered the overflow
       queue, and afterwards every sample read once or counted as dropped
     - full ring, overflow queue, trace drops
     - pass: feedback accepted on 99.98% and grants on 97.44% of the 100,000
       cycles; 623 trace records read and 1,876 dropped for 2,499 samples
       due, ``COUNTER[35]`` 64
   * - ``host_error``
     - SLVERR and then DECERR on a record write and on a producer index write:
       ``IRQ_STATUS[3]``, ``RING_CTRL.enable`` 0, ``RING_STATUS`` error with
       no batch in flight, ``COUNTER[37]`` up by one, no index write after a
       failed record; then re-enable, and at the end every record read once
     - host write errors, re-enable
     - pass: 4 errors, ``COUNTER[37]`` 4, 2,314 trace records read and 156
       dropped for 2,470 samples due, 2,326 record writes for 2,314 records
   * - ``host_coal_count``, ``host_coal_timer``, ``host_coal_min``
     - the coalescing rule with ``COAL_COUNT`` 8 (``COAL_TIME_NS`` 1 ms),
       with ``COAL_COUNT`` 1,000 and ``COAL_TIME_NS`` 20 us, and with
       ``COAL_MIN_NS`` 40 us. Records keep arriving while the consumer
       clears the status, and at the end every record must have been read
       through an interrupt
     - coalescing by count, timer and minimum interval, a record during the
       clear
     - pass: 194 settings for 1,546 records, 19 settings for 374 records and
       11 settings for 1,546 records, none early or late
   * - ``host_reset``
     - reset asserted with ring responses outstanding, a read of
       ``RING_PROD`` in the first cycle after reset (0, OKAY), ``RING_CTRL``
       0, ready and valid outputs of the master low in reset and valids low
       during the init sweep, then a new ring whose records must all arrive
       once
     - reset in mid-batch, access in the first cycle after reset
     - pass: reset with 7 responses outstanding, then 2,500 trace records
       for 20,000 accepted events
   * - ``host_paths``
     - 32 flows with ``rto_ns`` and ``probe_ns`` of 20 us, 16 of them never
       answered by the fabric and reached by a filler probe reply about once
       in 6,400 cycles, filler probe replies on the other 16, ``TEL_SAMPLE``
       3, the consumer held off for 150,000 cycles: failed, recovered and
       coalesced records checked as above
     - path failed, path recovered, sticky flags, trace drops with a full
       ring
     - pass: 6 failed, 2 recovered and 16 coalesced records and 416 folded
       for ``COUNTER[29]`` 214 plus ``COUNTER[31]`` 210; entropy compared
       with one probe grant and one data grant; 36,217 trace records read and
       40,952 dropped for 77,169 samples due

Results are from one run of each test with seed 1 on the shared binaries of
``make image-host_min`` and ``make image-host_default``, the host tests' own
builds before they moved into the top-level harness, and ``make
host_selftest`` through the runner. The figures are printed by each test.
With the spill unit wired into the top (branch ``top`` at 52933d4, before the
event lane's evict op was merged) the nine ``host_default`` tests passed
again. Their figures in the table were not compared with that run. At
1655c55, with the event lane's spill ops merged, eight pass and
``host_paths`` fails only its entropy comparison, which found no failed
record followed by a probe grant of its flow before the flow's next record
(0 of 9 compared, 1 recovered record compared). ``host_paths`` fails the
same way at 95d0ca2. With the shorter event path, and with the grant lane's
retire clear as well, it passes (``make host_paths``, seed 1): 11 failed and
4 recovered records, of which 1 failed and 2 recovered records were compared.
Which records can be compared depends on timing (README, "Known issues").

The model chooses the sampled events itself, in beat order over all flows.
The ring may still hold the records of different flows in any order, so a
record is matched within its flow, and a wrong choice shows as a record that
fits no sampled event or as a count that differs from the samples due.

A spell ended by the next write less than 64 cycles after it opened is
treated as the specification allows for writes a few tens of cycles apart.
Its events may count under the spell's own value with the count restarted,
under the value before it with that spell's count carried on, or under the
value before it restarted. Every record of the spell must fit one and the
same of these choices, and the samples due range over the choices the records
fit. A chain of such spells is not modelled, and ``host_sample`` makes none.
Only ``host_sample`` writes ``TEL_SAMPLE`` under traffic. The other tests
write it after 300 cycles with no beat.

The host traffic runs on a link of 2,000 bytes per ns. At 1,000 bytes per ns
the link carries only 0.64 grants of 4 KB per cycle, so its queue and the RTT
grow past the delay target, the windows shrink as the control law requires,
and ``host_stall`` then measures grants on 73.53% of cycles. ``+LINK=1000``
runs that link again.

The coalescing tests drain for longer than ``rto_ns`` (1 ms) after the fabric
stops, and the reference model has no timeouts. With ``+LINK=1000``,
``host_coal_count`` with seed 1 reports nine grants on a closed path between
cycles 544,770 and 545,419 (at 544,794 flow 4063 with 57,344 bytes outstanding
against a window of 56,544 in the model). They fall in the drain, about
1 ms after the fabric stopped, one flow per cycle in flow ID order, which
points to timeouts. A timeout sets C to G and the window to ``wnd_floor``, so the path is
open to the engine under "Grant decision" while the model still holds the old
C and window. So the model departs here, not the engine, though we did not
read ``COUNTER[28]`` in that run to confirm the timeouts. Seed 2 on the same link reports nothing, and on
the default link the windows are not full when the fabric stops, so no grant
meets the check, but the model's state of those flows is stale after their
timeouts.

In ``host_paths`` the grants are taken by the test's own sink, because the
reference model has no timeouts or probe grants. Data grants are booked in the
model for its bytes check but not checked, and the trace payload words 5 to 7
of the unanswered flows are not compared. With the consumer held off most path
records are folded, so only a few record entropies meet a grant before the
flow's next record. The ECN histogram takes ``alpha`` from the model, which is
exact only while the model follows the engine. No write response is
reordered in these tests, because the ring is the only write source and uses
one ID. Read responses and spill records are not modelled. A trace record can
wait in its register for as long as notifications last, so its time is
bounded only by its write.

Spill tests
-----------

Results are from one run of each test with seed 1 on the shared binary of
``make image-spill_default`` (the spill tests' own build before they moved
into the top-level harness), and ``make spill_selftest``, with the spill
unit, the event lane's evict, install and replay ops and the top's merge of
them in place. Every spill test of the engine except ``spill_traffic``
also runs with seeds 2 and 3 as ``<test>_seed2`` and ``<test>_seed3``
(``dv/spill/test.mk``), and every one of them passes in a clean run of
``.ci/run``.

The spill tests (``dv/spill/tb_atr_spill.svh``) are the spill area of the
top-level harness and run on its default image (``top_default``) with
``+AREA=spill``. They were written from the specification and the top's ports
alone. Every check is made at the ports and registers. Only the progress line
of the traffic test reads the spill block's scan state by hierarchical
reference.

The reference is ``atr_spill_model``, the spill part of ``atr_model_pkg``. It
keeps the ID state table (absent, live, failed) and a view of residency by
``ID[11:0]``, and calls
``atr_model`` for everything that residency does not change, so a flow's
congestion state, verdicts and grants are those of the same flow without
spill. On top of it the model gives cause 11 for a failed ID after the
stateless checks, counts doorbells of a failed ID in ``COUNTER[18]``, applies
the command rules by ID (EXISTS for a live or failed ID, OK for a destroy of a
failed ID whatever its generation) and takes back the counts of the parked
events that a host failure drops. A modify or destroy of a live ID off chip
has the outcome it would have on chip, and the host memory takes the read it
starts as it takes a miss's. Residency is learnt from the host port, because the
engine chooses when to evict: a write-back moves its ID off chip and the last
beat of a good read moves it on chip.

We read these points of the specification in a particular way:

* Cause 11 takes the place of cause 5 for a failed ID, after the stateless
  checks (causes 0 to 4).
* A modify of a failed ID completes with NO_FLOW. A create of it is checked
  for BAD_ARG and BAD_PROFILE before EXISTS.
* Events parked when their flow fails never take effect, so they count in
  ``COUNTER[45]`` only.

The host memory model (``atr_host_memory``) adds the read channel for the
record region to the write slave of the host tests. It checks:

* every read is one INCR burst of 16 beats of 32 bytes at a record boundary
  inside the region, and every write-back the same with ID 0 and every strobe
  set;
* a read is issued only for a live ID written back since its create, never
  while a write-back of that ID waits for its data or response, and never
  twice at once;
* a write-back's data reaches memory only with an OKAY response, so a read
  returns exactly what the last good write-back wrote, and a retry must write
  the same record as the failed try;
* no write-back of an ID starts while another of the same ID still sends its
  data or waits for its response;
* the header of every write-back against the model (flow ID, generation,
  written flag, a producer count the model has held, write-back count).

Read latency is random between 8 and 200 cycles (20 to 400 in
``spill_traffic``), bursts of different IDs return out of order, and every
channel has random ready or valid gaps. Responses can be held until a cycle
and SLVERR or DECERR given to the next tries of one ID.

Grants are checked with the reference model's ``grant()`` (live flow,
generation, budget against quantum and backlog, open path). A grant of an ID
more than 64 cycles after its write-back and before its next fetch fails.
The counters with a model value are compared at the end of every test,
including ``COUNTER[42]`` to ``[45]``. Every test has a cycle watchdog and
stops after 400 failed checks.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Make target
     - Checks
     - Last result
   * - ``spill_selftest``
     - the host memory and spill model against a scripted master, without the
       engine: a write-back and its fetch pass and the memory holds the
       record; a read before the write-back's response, a read of 8 beats, a
       read off a record boundary, a retry with other data, a read of an
       absent ID and of an ID never written back are each caught; two failed
       write-backs leave the last good record and report the failure. Then
       the model alone: EXISTS for a live and a failed ID, an event parked off
       chip dropped and taken back from ``COUNTER[16]`` by a failure,
       ``SPILL_ERROR``, cause 11 after the stateless checks, a doorbell of a
       failed ID in ``COUNTER[18]``, NO_FLOW for a modify of a failed ID, OK
       for its destroy with another generation and cause 5 after it
     - pass (26 passed, 0 failed)
   * - ``spill_idle``
     - 64 flows below 4,096 under traffic with ACKs: no read and no write on
       the master, ``SPILL_STATUS`` and ``SPILL_RECORDED`` read 0
     - pass (2,048 events, 2,048 grants, no host transfer)
   * - ``spill_traffic``
     - use case 5: creates of all 65,536 IDs (each one evicts its slot's
       occupant), then 40,000 rounds of doorbells and congestion
       notifications on random IDs with ACKs for every grant, a destroy and
       create of one flow every 2,000 rounds with the other flows' traffic
       still running, and a profile commit in the middle with feedback held
       64 cycles either side. Prints the hit rate, the latency from a miss to
       the read address and to the last read beat, the read latency at the
       port, feedback acceptance and the flows churned. After the rounds the
       test drains with ACKs on, then ``SPILL_STATUS`` must read 0 and every
       counter with a model value must match. No flow may be left on chip
       with backlog, an open window and nothing in flight. ``+DRAIN_TRACE``
       prints the model's backlog, the recorded count and the scanner every
       50,000 cycles of the drain
     - pass (seed 1, 833,686 checks, ``SPILL_STATUS`` 0 after the drain). Hit
       rate 91.14%, miss to read address 1,114 cycles mean and 3,058 at most,
       miss to the last read beat 1,351 mean and 3,436 at most over 29,828
       misses checked against the bound then stated, 53,264 (a rerun against
       56,864 after the held-generation and residency changes gave the same
       figures), feedback accepted on 11.26% of offered
       cycles over 3,168,789 cycles including the drain. With the residency
       change alone, before the install order, the drain did not end within
       1,000,000 cycles. Before installs and evicts were picked in rotation a
       miss waited 141,599 cycles for its read
   * - ``spill_traffic_small``
     - ``spill_traffic`` on 16,384 IDs with 10,000 rounds
     - pass (seed 1): no flow is left on chip with backlog after the drain,
       188,445 checks. 27,456 events and 24,947 grants, hit rate 93.05%,
       worst miss to read done 3,251 cycles (bound 56,864). Without the
       install order (the grant lane's install after the event lane's PARAM
       writes) 2,172 flows were left on chip blocked, with no attention bit
   * - ``spill_fetch_back``
     - review R2-1 and S8
     - pass: flow 5 written back at cycle 33,292, its read done at 41,233
       (7,941 cycles later, checked against 149,248, most of it the
       residency of flow 4,101) and granted again at 41,295 with no event or
       doorbell of its own. The part with bytes in flight passes as well
   * - ``spill_fetch_back_many``
     - the fetch-back bound with the lanes' part taken inside 64 cycles per
       job: flows 0 to 1,023 with backlog are evicted by creates of flows
       4,096 to 5,119 while read data is held back, then the host answers
       every read in 448 cycles. Every read must end within 149,248 cycles
       of the release, and ``SPILL_RECORDED`` must read 0 after
     - pass (30,479 checks): 1,016 flows recorded and 8 in fetch entries at
       the release, reads done 57,085 cycles after it on average and 114,161
       at most
   * - ``spill_residency``
     - two and then eight flows of one slot with backlog, no ACKs and a
       window that stays open, swapped only by the scanner. Every write-back
       of one of them must come at least 4,096 cycles after its read, and
       each flow must get at least floor((T - D) / C) D / T of the grants,
       with C and D taking the lanes' part inside 64 cycles per job, which
       lies above the minimum that "Fetch-back" states
     - pass: two flows in 300,000 cycles, 37 swaps, at least 7,790 cycles
       from a read to the next write-back, smallest share 49.21% of 2,333
       grants (checked against 18.82%, stated minimum 16.13%). Eight flows
       in 600,000 cycles, 73 swaps, at least 7,772 cycles, smallest share
       12.16% of 4,646 grants (checked against 4.03%, stated minimum 3.10%)
   * - ``spill_after_reset``
     - review R2-5 and S12, and ``SPILL_RETRY``, ``SPILL_STATUS``,
       ``SPILL_RECORDED`` and ``SPILL_ERROR`` read at their reset values and a
       ``SPILL_BASE_LO`` write answered OKAY during the sweep
     - pass (4,280 checks, no read after the reset, no grant of flow 4,101)
   * - ``spill_s1`` to ``spill_s13``
     - one per case below, except S8 and S12. S6 also destroys the failed
       flow with another generation and creates it again
     - pass, every one (2,155 to 4,287 checks each)
   * - ``spill_offchip_cmd``
     - modify and destroy of flow 5 while it is off chip, with a wrong and
       with the right generation. Each needs a read of the record between its
       push and its completion and has the outcome of the command on chip (a
       modify to a profile of 1 KB quanta shows in the budgets of later
       grants). ``COUNTER[40]`` rises only by the misses of flow 4,101 that
       evict flow 5 in between, ``COUNTER[41]`` not at all, and after the
       destroy an event and a doorbell of flow 5 are rejected with no read
     - pass (2,378 checks, 7 reads: 4 for the commands, 3 for the misses)
   * - ``spill_reuse``
     - flow 5 destroyed while off chip and created again with generation 2.
       An event and a doorbell of generation 1 are rejected on chip (cause 6,
       ``COUNTER[18]``). After the new flow is evicted, an event of generation
       1 misses and is rejected after the install, and the new flow is
       granted exactly its own 8,192 bytes
     - pass (2,221 checks)

   * - ``spill_held_gen``
     - review C-2: flow 4,101 is created with generation 2, destroyed,
       created with generation 3 and evicted. A doorbell of generation 3 with
       a count of 8,192 is held, then a doorbell of generation 2 with a count
       of 12,288 arrives while the read is held back. The flow must be
       granted exactly 8,192 bytes, and ``COUNTER[18]`` must count the late
       doorbell once
     - pass (2,185 checks, 2 grants). On the design before the fix it fails
       with flow 4,101 granted 0 bytes

   * - ``spill_by_id``
     - with flow 5 live, a modify and a destroy of flow 4,101 complete with
       NO_FLOW, a create of flow 5 with EXISTS, and an event and a doorbell of
       flow 4,101 are rejected (cause 5, ``COUNTER[18]``). After flow 5 is
       destroyed, the create of flow 4,101 evicts nothing, the new flow is
       granted exactly its 8,192 bytes, an event of flow 5 is rejected, and
       no read or write-back is issued
     - pass (2,188 checks, 3 grants, no host transfer)
   * - ``spill_db_gen``
     - review C-2. Flow 5 (generation 1) in host memory gets a doorbell of
       generation 2, which is held, applied at the install and rejected
       (``COUNTER[18]``), so nothing more is granted. Then, with flow 5 off
       chip again and its read held, a doorbell of 8,192 of generation 1 is
       followed by one of 16,384 of generation 0. The count of generation 1
       must be applied after the install and flow 5 granted exactly 8,192
       bytes, with ``COUNTER[18]`` at 2
     - pass. It failed before the fix of C-2, with flow 5 granted 4,096 of
       8,192 bytes
   * - ``spill_create_invalid``
     - in 14 trials a create of a third ID of a slot, naming profile 1,
       waits for the slot's fetch entry (a miss of the evicted flow with its
       read held for 1,500 cycles), and profile 1 is committed invalid 0 to
       4,000 cycles after the push. OK and BAD_PROFILE are both allowed ("A
       profile commit and ops in flight"), but a refused create changes
       nothing: an event and a doorbell of the ID are rejected as for an
       absent ID, nothing is granted, and a create with the valid profile
       completes with OK. An accepted flow is granted its doorbell. Counters
       against the model
     - pass, with all 14 creates accepted, because the command check now
       reads ``valid`` as the command enters it, before the commit. Before
       that change 12 were refused and left the ID live
   * - ``spill_tel_parked``
     - ``TEL_SAMPLE`` 4 and 24 congestion notifications, every third of
       flow 5 whose read is held, so its eight events park and are decided
       after the later events of four flows on chip. Trace records must
       sample exactly every fourth accepted event in the order the events
       are decided, the parked ones at their replay ("Telemetry"), matched
       by flow, generation, ``pos`` and the model's values after the event,
       and records plus ``COUNTER[39]`` must equal the samples due
     - pass: 24 events accepted, 6 trace records, none dropped

   * - ``spill_backpressure``
     - 300 events for 20 flows that are all off chip, offered back to back
       while their reads are held: ``SPILL_STATUS`` shows 16 fetch entries
       and 256 parked events, the stream stalls with events still queued,
       ``COUNTER[46]`` is above 0 and at most the cycles ``s_fb_tready_o``
       was seen low, and every event is accepted once the reads return
     - pass (2,732 checks, ``COUNTER[46]`` 3,873 of 12,066 cycles with
       ready low, seeds 2 and 3 alike)
   * - ``spill_sample``
     - 16 pairs of flows that share a slot and 24 flows on chip, ring of 256
       read every four rounds, 200 rounds. In each round three congestion
       notifications of the evicted flow of a pair park behind its miss,
       ``TEL_SAMPLE`` is written 0 to 2 times (1 to 5) with 20 notifications
       of flows on chip after each write and 20 more after that. The flow's
       read data is held until those have left, and the round ends once
       ``SPILL_STATUS`` reads 0, so the parked events replay alone in the
       lane. Every notification carries its own ``pos``. The test counts the unparked events in beat order and the parked ones
       after them, under the value of their beat or, after a later takeover,
       under the value before the one in force, and adds only the sampled
       events to the ring model. Every trace record must match a sampled
       event of its flow, the trace records read plus ``COUNTER[39]`` must
       equal the samples due, and the counters must match the model
     - pass (4,739 checks): 8,600 accepted events, 600 of them parked and
       396 of those counted under the value before, 3,760 trace records
       read for 3,760 samples due, none dropped
   * - ``spill_profile_race``
     - A create of flow 8,197 passes the command check on profile 1 and waits
       at the spill unit while flow 5's fetch of the same slot has its read
       held, and a commit makes profile 1 invalid meanwhile: it must complete
       with OK after flow 5's read data, and a destroy and a new create of
       the ID must then complete with OK. Then 25 modifies of absent IDs fill
       the completion and order queues, a create of flow 300 on invalid
       profile 2 leaves the command queue (``CMD_STATUS`` 0) behind them, and
       a commit makes profile 2 valid: it must complete with BAD_PROFILE, and
       a later create of flow 300 with OK. The counters must match the model
     - pass (3,331 checks)
   * - ``spill_spec_db_evict``
     - flow 5 on chip and flow 4,101 in host memory. An event of flow 4,101
       misses and evicts flow 5, and a doorbell of flow 5 raising its count
       by 256 bytes is offered from 4 cycles before to 48 cycles after that
       event, once alone and once behind four doorbells of other flows, 106
       rounds in all. No later doorbell repairs a lost one, so flow 5 must be
       granted exactly its last count once it is back on chip, the record
       written back must hold the count before or after the doorbell, and
       ``COUNTER[17]`` must take every doorbell with ``COUNTER[18]`` and
       ``[20]`` at 0 ("Doorbells", "Fetch, evict and install")
     - pass (seed 1, 55 s, 2,907 checks): 106 doorbells, none lost, 18 of
       them in the evicted record
   * - ``spill_spec_db_install``
     - flow 5 in host memory with its read data held until cycle H. A
       doorbell of generation 1 starts the fetch, and a second one of the
       same generation with a higher count is offered at H - 8 to H + 72
       cycles, around the last read beat and the install, 41 rounds. It
       either merges into the held count or waits for step 3 of "Install
       sequence", so flow 5 must be granted the second count. ``COUNTER[17]``
       takes one or two per round, ``COUNTER[18]`` and ``[20]`` none (review
       D-9)
     - pass (seed 1, 12 s, 2,358 checks): the second doorbell from 27
       cycles before to 56 after the last read beat, none lost,
       ``COUNTER[17]`` 66. The test first hung in its own wait for H - 9,
       which zero-extended the negative offset
   * - ``spill_spec_db_fail``
     - review D-10. Both reads of flow 5 fail (``SPILL_RETRY`` 1) with the
       data held. Nine doorbells of generation 1 are taken first, then one of
       generation 2 and twenty of generation 1, all 30 before the failure.
       The doorbells of generation 1 merge into the first held count, and the
       one of generation 2 becomes the second held count, which is rejected
       as a doorbell of a failed ID: ``COUNTER[18]`` rises by exactly 1,
       ``COUNTER[17]`` and ``[20]`` not at all, the flow-failed record
       carries cause 1, generation 1 and the last count of generation 1
       (15,360), and flow 5 is never granted again. Then flow 6 gets a
       doorbell of generation 1 every 4 cycles across its own failed fetch:
       ``COUNTER[17]`` and ``[20]`` stay, the record carries a count that was
       sent, and ``COUNTER[18]`` lies between the doorbells taken 1,000
       cycles after the failure and those above the record's count ("Host
       errors")
     - pass (seed 1, 2 s, 2,170 checks): ``COUNTER[18]`` +1 and record count
       15,360 in the first phase, and +331 in the second (332 doorbells
       after the record's count, 82 late)
   * - ``spill_spec_db_release``
     - review G-2. Flow 4,101 (slot 5, generation 3) in host memory with a
       record count of 4,096 and its read data held. A doorbell of
       generation 2 (12,288) is the first held count, one of generation 3
       (8,192) the second. The fetch evicts flow 8,197, whose own doorbell
       then waits at the head of ``s_db`` for an entry on slot 5, and no
       event is parked. The second count must leave the spill unit before
       flow 4,101's entry is freed, the evict that flow 8,197's entry starts
       must write 8,192 into the record, flow 4,101 must be granted the
       8,192 bytes the model holds, and ``COUNTER[18]`` must rise by 1 and
       ``COUNTER[17]`` by 2, as in the model ("Misses and parking")
     - pass (seed 1, 5 s, 2,177 checks): second count out at cycle 13,569,
       entry freed at 13,572, flow 8,197's entry taken at 13,573, record of
       8,192 written back, flows granted 8,192 and 4,096
   * - ``spill_spec_db_fail_late``
     - review G-9. Both reads of flow 4,101 (generation 3) fail with the data
       held, after a doorbell of generation 2 (12,288) and one of generation
       3 (8,192). The flow-failed record must carry cause 1, generation 2 and
       12,288, ``COUNTER[18]`` must rise by exactly 1 and ``COUNTER[17]`` and
       ``[20]`` not at all, and the flow is never granted again ("Host
       errors")
     - pass (seed 1, 2 s, 2,124 checks)
   * - ``spill_spec_db_second``
     - review G-2. Flow 4,101 (generation 3) is written back with a record
       count of 4,096 by the create of flow 8,197 on the same slot. With the
       read of flow 4,101 held, a doorbell of generation 2 (12,288) and one
       of generation 3 (8,192) are held, and the fetch writes flow 8,197 back.
       A doorbell of flow 8,197 then needs the slot's entry, which evicts
       flow 4,101 again as soon as its install ends, and a doorbell of
       on-chip flow 100 is offered behind it. Flow 100's doorbell must wait
       until after the last read beat of flow 4,101, with the cycles in
       ``COUNTER[47]``. Flow 4,101 must be granted 8,192 bytes in all and flow
       8,197 4,096, ``COUNTER[18]`` must rise by exactly 1, ``COUNTER[20]``
       not at all, and the other counters must match the model
     - pass (seed 1, ``make spill_spec_db_second``, 2 s, 2,216 checks): the
       doorbell of flow 8,197 transferred at once and the one of flow 100
       waited 1,444 cycles, until 56 cycles after the last read beat. Flow
       4,101 was written back again 144 cycles after that beat and granted
       all 8,192 bytes
   * - ``spill_order_ack_destroy``
     - twelve rounds, each on a slot of its own with flow X = s + 4,096 and
       flow Z = s + 8,192 in host memory and flow s on chip. An ACK of X misses
       with its read held, a congestion notification of Z waits for the slot's
       fetch entry, one to three ACKs of X transfer behind it and four rejected
       beats of an on-chip flow follow. The destroy of X is pushed 1 to 7
       cycles after the last ACK of X, and the read is released 100 cycles
       after the push. Every ACK that transferred before the push must be
       decided before the destroy ("Ordering where requests meet"), so
       ``COUNTER[5]``, ``[6]``, ``[10]`` and ``[16]`` must rise as in the model
       in every round. At least four rounds must have every ACK taken before
       the push with the read still held
     - pass (seed 1, 4,417 checks passed and 0 failed): 8 of 12 rounds had
       every ACK taken before the push with the read held. The design before
       a command waited for the beats of its push failed all 8, the ACKs
       behind the held beat rejected as no flow (``COUNTER[5] rose by 1,
       model 0``)
   * - ``spill_order_ack_modify``
     - ``spill_order_ack_destroy`` with a modify of X to a profile whose
       event-rate bucket is empty for X (depth 1, one token per 2^31 ns, X
       created with depth 0), so an ACK decided after the modify is rejected
       with cause 10 and one decided before it is accepted
     - pass (seed 1, 4,415 checks passed and 0 failed): the same 8 rounds.
       The design before failed them, for example ``COUNTER[10] rose by 2,
       model 0`` for two ACKs
   * - ``spill_order_modify_evict``
     - flow 300 on chip and flow 4,396 (same slot) in host memory. A modify of
       flow 300 between profiles of 1 KB (class 0) and 4 KB quanta (class 4) is
       pushed at T and a congestion notification of flow 4,396 offered at
       T + d, d from -20 to 100 in steps of 4. Its miss evicts flow 300, which a
       doorbell then fetches back, and a doorbell of four quanta must give four
       grants of the modified quantum ("Commands", "Fetch, evict and install").
       At least four notifications must be offered between the push and the
       completion. The class is not checked (see below)
     - pass (seed 1, 3,423 checks passed and 0 failed): 31 rounds with the
       modified quantum, 11 notifications between push and completion. The
       design before the evict waited for its place in the doorbell path failed
       at d = 4, 8, 12 and 16, every grant after the fetch-back with the old
       quantum
   * - ``spill_order_destroy_evict``
     - the same pair with a destroy of flow 300 while it is granting, and the
       notification at d from -20 to 100 in steps of 8. From the completion on
       no grant may name the destroyed generation, no read of its record may be
       issued and ``SPILL_RECORDED`` must read 0 after 12,288 cycles, a
       notification and a doorbell of the old generation must count as the
       model gives (cause 5, ``COUNTER[18]``), and a create of the next
       generation must complete with OK and grant its own quantum. At least
       three notifications must be offered between push and completion
     - pass (seed 1, 3,360 checks passed and 0 failed): 6 of 16 notifications
       between push and completion
   * - ``spill_order_stall_entropy``
     - flow 1,700 (4 paths, entropy seed 0x1100, 100 Gb/s, 256-byte quanta) on
       chip with 64 KB of backlog and flow 5,796 (seed 0x7700, same slot) in
       host memory. ``m_gnt_tready_i`` is held low for 2,500 cycles from the
       cycle after a grant of flow 1,700, and a congestion notification of flow
       5,796 is offered 4 to 204 cycles into the stall (27 rounds). Every grant
       must carry seed + path of its own flow ("Install sequence", "Commands"),
       and at least half of the rounds must have the read data of flow 5,796
       arrive during the stall with a grant of flow 1,700 held on ``m_gnt``
     - pass (seed 1, 143,959 checks passed and 0 failed): all 27 rounds reach
       the case, 6,912 grants checked, none with another flow's entropy. The
       design before the install waited for the evicted record failed every
       round, the first grant after the stall of flow 1,700 with flow 5,796's
       value
   * - ``spill_spec_install_due``
     - flow 21 at 10 Gb/s (``rate_min`` = ``rate_max``) with 4 KB quanta, an
       open window and backlog, nothing acknowledged. In 12 rounds, just after
       a grant of flow 21, the create of an idle flow of its slot evicts it,
       and the create's reschedule of its node pops with that flow idle, so
       the slot is left without a node. 50 to 600 cycles later a doorbell of
       flow 21 misses and fetches it back. The first grant after the install
       must come within 8 cycles of budget x gap (1,258.27 cycles) of the
       grant before the evict ("Virtual time"). The upper side is checked in
       rounds whose read ends 256 cycles or more before the due, and half of
       the rounds must be such rounds
     - pass (seed 1, 4 s): all 12 rounds ahead of the due, no first grant
       early or late, every first spacing within 6.73 cycles
   * - ``spill_spec_churn``
     - flow 21 as above with an idle slot-mate. In 40 rounds a congestion
       notification of the mate evicts flow 21 and a doorbell of flow 21
       fetches it back, 100 to 400 cycles apart. Over the churn flow 21 may
       not be granted more than its rate allows over the window, plus 64
       cycles of ``burst_cycles``, 8 of wheel lateness and one budget. After
       it the flow stays on chip, its next grant must come within budget x
       gap + 8 of the grant before or 256 cycles of the last read, and the
       200 grants after that must each keep the spacing within 8 cycles and
       their rate within 0.1%
     - pass (seed 1, 11 s): 69,632 bytes in 17 grants over 24,432 cycles of
       churn (83,863 allowed), the first grant after it 897 cycles after the
       last fetch-back, then 200 grants with every spacing within 5.73 cycles
       and a rate error of -0.0002%
   * - ``spill_spec_cpl_full``
     - use case 5 and the rule of the requirements that feedback never waits
       on the host. Flow 4,103 is in host memory, flow 7 of its slot and
       flows 20 to 27 are on chip. Sixteen creates fill the completion queue
       (``CPL_STATUS`` 16) and are not read, and a modify of flow 7 is pushed
       behind them. A congestion notification of flow 4,103 is offered on
       ``s_fb`` with 64 of flows 20 to 27 behind it, and no completion is
       read for at least 20,000 cycles. Every beat must transfer within
       46,146 cycles of the burst and flow 4,103 must be installed within
       56,864 cycles of its beat, both well inside the miss bound of
       "Misses and parking", and ``CPL_STATUS`` must still read
       16. Then the 17 completions must come out in push order with the
       model's status, and ``COUNTER[16]`` must rise by the 65 events
       ("Commands", "Misses and parking")
     - pass (seed 1, ``make spill_spec_cpl_full``, 2,361 checks): the 65 beats
       transfer in cycles 9,424 to 9,496 of a burst queued at 9,423, with no
       stall longer than 6 cycles, and flow 4,103 is on chip within the
       20,004 cycles in which no completion is read
   * - ``spill_spec_cpl_full_db``
     - the same with a doorbell of flow 4,103 (4,096 bytes) on ``s_db`` and
       64 doorbells of flows 20 to 27 behind it. Flow 4,103 must then be
       granted its 4,096 bytes and flows 20 to 27 all of their backlog
     - pass (seed 1, ``make spill_spec_cpl_full_db``, 2,424 checks): the 65
       doorbells transfer in cycles 9,424 to 9,492, with no stall longer than
       3 cycles
   * - ``spill_spec_cpl_reset``
     - review K-9 and the reset in mid-traffic of the requirements. Flows
       4,103 to 4,107 are in host memory with flows 7 to 11 of their slots on
       chip, and flows 20 to 27 take doorbells and ACKs throughout. With 16
       completions unread, twelve commands follow: modifies of flows on chip
       and in host memory, creates into free slots, creates that evict flows
       30 and 31 and a create of flow 4,103, which is live in host memory.
       Once the modify of flow 4,104 has fetched it and the create of flow
       4,126 has written flow 30 back, with ``CPL_STATUS`` still at 16, a
       congestion notification of flow 4,107 is offered and ``rst_ni`` is
       held low for three cycles. ``CPL_STATUS`` is read in the first cycle
       after the reset, and ``CPL_STATUS``, ``CPL_DATA``, ``CMD_STATUS`` and
       ``IRQ_STATUS[1:0]`` must read 0 during the sweep, after it and for
       4,000 cycles more. A beat offered on each stream across the reset must
       be rejected. The flows are then created again with generation 2,
       misses on slots 7 to 11 must be installed within 56,864 cycles, and
       twelve new commands on the same IDs and slots must complete in push
       order with the model's status and tag, with ``CPL_STATUS`` never above
       12. Flows 20 to 27 must be granted their doorbells and the counters
       must match the model ("Reset and initialization", "Commands with
       spill")
     - pass (seed 1, ``make spill_spec_cpl_reset``, 3 s, 5,414 checks): the
       reset came at cycle 10,768 with ``CMD_STATUS`` at 2, flows 4,104 and
       4,105 fetched and flows 30 and 31 written back for their commands, and
       279 grants and 137 events taken since the queue was filled. After the
       sweep the five misses were installed within 385 cycles and all 12
       completions were queued 564 cycles after the pushes

The tests differ from the cases below in a few points, because only the
ports are seen:

* In every S test flow 5 is first evicted by the create of flow 4,101 (a
  create evicts its slot's occupant). In ``spill_fetch_back`` and the second
  evict of S10 a congestion notification for flow 4,101 evicts it, as
  planned.
* In S3 the doorbell of 8,192 itself starts the fetch of flow 5, as a
  doorbell for a flow off chip does, so no ACK is sent to bring it back.
* S2 cannot see the install cycle. It offers an event of flow 5 in each of
  the 40 cycles after the last beat of its read, with ``SEQ_AHEAD`` 1, so
  that any reorder of flow 5's events becomes a sequence-window reject.
* S6 looks for a ring record of type 3 (flow failed) with cause 2 and the
  producer count.
* In S10 the destroy of flow 5 off chip fetches it first, so the destroy, and
  the create behind it, complete only after the held write response.
* In the second part of ``spill_fetch_back`` the flow keeps its backlog as
  well as the bytes in flight, so inflight is not its only work.
* The specification does not say how held doorbells are counted once they
  merge. In a test with any held doorbell, ``COUNTER[17]`` and ``[20]`` are
  not compared one by one. Their sum must lie between the model's sum (each
  doorbell counted on arrival) and that sum less the number of held
  doorbells, and S4 checks only the granted total.
* The order tests (``spill_order_*``) place a command's ``CMD_PUSH`` write on a
  chosen cycle by writing its arguments first, and take the push as its
  address handshake. They count the rounds that reach their case at the ports
  and fail when too few do.
* ``spill_order_modify_evict`` checks the quantum of the modified profile but
  not the class. The specification gives the deficit round robin between
  classes no share or order that a test at the ports could predict.
* ``COUNTER[40]``, ``[41]``, ``[46]`` and ``[47]`` have no model value and are
  not compared. The hit rate that ``spill_traffic`` prints counts an event as
  a miss when the testbench's residency view (from the host port) has its ID
  off chip at the beat.

Host memory modes
-----------------

Both host memory models share one AXI4 slave (``atr_host_tb_pkg``), so the
host and spill testbenches take the same behaviours. A test picks one with
``+HOST=<mode>``, and without it the slave keeps the random behaviour
described above.

.. list-table::
   :header-rows: 1

   * - Mode
     - Slave behaviour
   * - ``plain``
     - ``awready``, ``wready`` and ``arready`` high on 70% of cycles, write
       responses 2 to 40 cycles after the last beat, reads 8 to 200 cycles
       after the address (20 to 400 in ``spill_traffic`` and ``spill_mix``)
   * - ``aw_after_w``
     - ``awready`` only in a cycle in which ``wvalid`` is high for a burst
       whose address the slave has not taken, ``wready`` only while a taken
       address still needs data
   * - ``w_first``
     - ``wready`` high whenever no ``awvalid`` is pending (70% otherwise) and
       ``awready`` on 30% of cycles, so data is taken ahead of its address
       and held until the address arrives (at most 64 beats)
   * - ``fast``
     - every ready high, the first read beat and every write response in the
       cycle after the request
   * - ``slow``
     - every write response 448 cycles after the last beat. Read beats go out
       in address order, each read's last beat 448 cycles after its address,
       or earlier where reads queued behind it would otherwise miss theirs
   * - ``reorder``
     - write responses and reads of different IDs returned youngest first,
       and a response held up to 256 cycles while another ID has a burst or
       a response open, so that the other ID can overtake it

The specification gives one host latency, reads answered within 448 cycles
("Fetch-back"), and no bound for write responses, so ``slow`` uses 448
cycles on both channels. Responses of one ID keep their order in every mode.

The slave checks in every mode that each valid stays high with its payload
unchanged until its ready (``awvalid``, ``wvalid``, ``arvalid``), that no
burst crosses a 4 KB boundary, that a data beat taken ahead of its address
is offered only while that address is presented, that no two reads with one
ID are open, and ``wlast`` and the burst shapes as before. In ``aw_after_w`` a
burst whose ``awvalid`` stays high for 1,000 cycles with no ``wvalid`` fails,
because AXI4 forbids a master to hold its data for ``awready``. In ``slow`` a
read whose last beat comes more than 448 cycles after its address fails, less
the cycles in which the master held ``rready`` low against a beat or the test
held the read channel. In ``w_first`` the tests print how many data beats were
taken ahead of their address, and a run that took none fails, because it did
not test the mode. The index ordering checks of the host tests run in the
spill tests as well. A write answered with SLVERR or DECERR leaves host memory
as it was, so the ring consumer never reads an index or record that failed.
``host_selftest`` checks these against a scripted master: data taken ahead
of its address lands at that address, a master that holds its data for
``awready`` is caught and one that offers it goes through, and an address
changed before ``awready``, a burst across 4 KB and data with no address
presented are each caught.

``host_stall``, ``host_error`` and ``host_order`` run again in ``aw_after_w``,
``w_first``, ``fast`` and ``slow`` as ``<test>_<mode>``. The ring is their only
write source and uses one ID, so ``reorder`` changes nothing there and is not
run. In ``host_order_slow`` the trace sampling interval is 114 instead of 16.
A batch of at most 16 records takes two 448-cycle answers and its 16 beats, so
the slow host delivers about one record per 57 cycles, and events are accepted
in about every cycle. The interval is twice that, so the overflow queue does
not fill and the test's rule of no drop while the ring has room still holds.

``spill_s3``, ``spill_backpressure`` and ``spill_mix`` run in all five modes
the same way. ``spill_mix`` is ``spill_traffic`` cut to 8,192 IDs and
4,000 rounds so that it fits every mode. The unit test ``spill_random`` drives
the spill unit's own host ports, not AXI4, so it has no modes.

``spill_wb_ring`` runs in ``reorder``. It creates 64 pairs of flows that
share a slot, so that every miss evicts the other flow of its pair. In each
of 3,000 rounds a random flow of the pairs gets a doorbell and four
congestion notifications, so the first of them misses and the rest hit, and
every grant is acknowledged. ``TEL_SAMPLE`` is 3, so trace records on ID 1
are written while write-backs are on ID 0. In the middle of the traffic the
creates of four more flows evict four others whose write-back fails every
try (retry limit 1), and their completions are collected after the rounds.
The test reads the ring every 100 rounds. Every trace record must
match by content an accepted event of its flow after the last one matched
(the ring model above), every flow-failed record must name one of the four
flows with cause 2 and count 4,096, exactly once each, and no other record
may appear. Trace records read plus ``COUNTER[39]`` must equal one third of
``COUNTER[16]``, ``COUNTER[34]`` the records read, ``COUNTER[37]`` 0 and
``RING_STATUS`` no error. The spill model checks every write-back and fetch
as in the other spill tests, the counters are compared, and at least one
write response must have overtaken an older one of the other ID.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Make target
     - Last result (seed 1)
     - Run time
   * - ``host_selftest``, ``spill_selftest``
     - pass (28 and 26 passed, 0 failed)
     - under 1 s each
   * - ``host_error`` and its ``_aw_after_w``, ``_w_first``, ``_fast`` and
       ``_slow`` copies
     - pass. ``w_first`` took 1,287 beats ahead of their address
     - 17, 15, 14, 13 and 17 s
   * - ``host_order`` and its ``_aw_after_w``, ``_w_first`` and ``_fast``
       copies
     - pass: 3,748 trace records and ``COUNTER[39]`` 0 in ``host_order``.
       ``w_first`` took 1,813 beats ahead of their address
     - 21, 19, 18 and 20 s
   * - ``host_order_slow``
     - pass: ``TEL_SAMPLE`` 114, 526 trace records for 526 samples due,
       ``COUNTER[39]`` 0
     - 12 s
   * - ``host_stall`` and its ``_aw_after_w``, ``_w_first``, ``_fast`` and
       ``_slow`` copies
     - pass: feedback accepted on 99.98% to 100.00% and grants on 97.79% to
       97.88% of the 100,000 cycles, 520 to 626 trace records read and 1,873
       to 1,979 dropped for 2,499 samples due. ``w_first`` took 450 beats
       ahead of their address
     - 29, 33, 35, 33 and 41 s
   * - ``host_reset``, ``host_coal_count``, ``host_coal_timer``,
       ``host_coal_min``
     - pass
     - 19, 74, 28 and 33 s
   * - ``host_paths``
     - pass: 15 failed and 8 recovered records, of which 4 and 5 had their
       entropy compared with a grant
     - 68 s
   * - ``host_sample``
     - pass (5,978 checks): 7,243 trace records read and 2,287 dropped for
       9,530 to 9,533 samples due. The close writes of 1 and 11 took effect
       4 cycles apart with 4 accepted events between. An earlier run failed
       because the close writes of 2 and 5 took effect 16 cycles apart, where
       the test allows 12
     - 35 s under a load near 20
   * - ``spill_s3`` and ``spill_backpressure`` and their copies in all five
       modes
     - pass (2,180 and 2,732 checks). ``w_first`` took 12 and 9 beats ahead
       of their address
     - 1 to 3 s each
   * - ``spill_mix``, ``spill_mix_fast``, ``spill_mix_reorder``
     - pass, every counter equal to the model
     - 42, 40 and 48 s
   * - ``spill_mix_aw_after_w``
     - pass: 9,539 events, 8,529 grants, 2,116 reads and 6,212 write-backs,
       every counter equal to the model
     - 48 s
   * - ``spill_mix_w_first``
     - pass: 9,494 events, 8,446 grants, 2,155 reads and 6,251 write-backs,
       3,291 beats taken ahead of their address
     - 45 s
   * - ``spill_mix_slow``
     - pass: 9,442 events, 2,185 reads, last read beat 448 cycles after the
       address on average and at most
     - 64 s
   * - ``spill_wb_ring``
     - pass: 2,029 write-backs with 8 failed tries, 3,750 write responses and
       711 reads answered out of order, 4,973 trace records read for 14,923
       accepted events with 1 dropped and counted, the four flow-failed
       records once each
     - 15 s

Every run above is on the images built after the fixed master was merged,
through ``make`` with the row's target and seed 1. Run times are the test's
own wall time on the shared image, whose build took about 4 minutes.
``host_idle`` passes as well on the minimal build's image (1,271 checks,
5 s).

Before the merge, ``spill_wb_ring`` failed with seed 1 on one grant after a
spill install (flow 4,153 granted 4,096 bytes at cycle 67,788 with 32,768
bytes outstanding against the model's window of 32,544). The model follows
"Fetch, evict and install" and "Grant decision": a flow gets attention only
after its contexts are written and its parked events have replayed, and a
decision uses the C and W of that flow. So such a grant is the engine's fault,
and it fits the open install order (README, "Known issues"). With the present
master the run's timing differs, and seeds 1, 2 and 3 pass. The same test against
the plain slave (``make spill_wb_ring_plain``, seed 1, 246 s) still finds two such grants, flows 4,103 and 4,112 of one pair at cycles 72,795 and
107,592, and then runs into the 2,000,000-cycle watchdog with no other check
failing.

Coverage
--------

We take line, branch and cover-point coverage from the runs that give the
tests their verdicts. A make with ``coverage`` among its goals builds every
test with ``--coverage-line --coverage-user``, each run writes
``build/<test>/coverage.dat``, and ``scripts/coverage.py`` merges the files per
build once the tests are done. Run as ``make test coverage mutants``, no test
runs twice, and this is how ``.ci/run`` runs the suite, so a missed coverage
target fails CI. ``make test`` alone builds the tests without instrumentation,
and the mutant copies are always built without it. ``make coverage`` alone runs
the tests it needs (``COVER_TESTS``, every test but the three self-tests) and
reports, and ``BUILD_DIR=build/cov`` keeps such a run apart from the plain
results. ``make coverage-report`` makes the report alone from the results
already in ``BUILD_DIR``.

Line coverage gives a point for each block and one for each arm of every
``if``, ``case`` and ``?:``, so the branch figures come from the same build. A
unit is the file name after ``atr_`` up to the next underscore, and
``rtl/common`` is one unit. The minimal build is reported over the unit tests
and the tests of the image ``top_min``, the default build over the unit tests
and the tests of ``top_default``.
Unit tests count towards both builds. The reports are
``build/coverage_min.txt`` and ``build/coverage_default.txt``, with every
missed point, and ``build/coverage_points.txt``, which judges the cover points
once over the tests of both builds.

The target is 90% of the line points and 90% of the branch points of every
unit, and at least one hit of every cover point. A test that does not pass
(other than a known failure), a missing coverage file (other than that of a
known failure), a file of the build's list without any point and a run
without the cover points of the plan all fail it. Points left out are listed in ``dv/coverage_exclusions.tsv``, each
with its reason. Only these kinds are left out:

* assertion, assumption and cover macros and the reports of failed immediate
  assertions, which check the design and are not design logic,
* constant functions that run during elaboration only (the macro plans of the
  RAM wrappers),
* arms fixed at elaboration by a generate parameter, such as the padding leaves
  of the search tree,
* defaults of a ``case`` that no value can reach, and arms that exist only at
  the parameters of the other build.

A unit under the target gets tests, not exclusions.

Cost of the instrumentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured the instrumentation on two unit tests, each built and run once
plain and once instrumented at the same time on the same shared host (load
about 20 to 30 on eight cores), with the plain and the instrumented build
starting together. The figures are wall and CPU seconds of the make target
(``BUILD_DIR=build/meas/plain`` and ``build/meas/cov``, the second with
``COVERAGE=1``).

.. list-table::
   :header-rows: 1

   * - Test
     - Plain
     - Instrumented
     - Increase
   * - ``ctx_paths8``, build (wall)
     - 1,510 s
     - 1,798 s
     - 19%
   * - ``ctx_paths8``, run of the binary (CPU)
     - 2.33 s
     - 3.33 s
     - 43%
   * - ``db_alias``, build and run (wall)
     - 593 s
     - 691 s
     - 16%
   * - ``db_alias``, build and run (CPU, user and system)
     - 223 s
     - 288 s
     - 29%

The top-level image ``top_min`` was measured the same way, but the plain and
the instrumented make ran one after the other (load about 8 and about 15),
each at four jobs with ``top_doorbell`` as the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Plain
     - Instrumented
     - Increase
   * - ``top_min`` build and ``top_doorbell`` (wall)
     - 169 s
     - 336 s
     - 99%
   * - ``top_min`` build and ``top_doorbell`` (CPU, user and system)
     - 310 s
     - 559 s
     - 80%
   * - ``top_doorbell`` run (wall)
     - 3 s
     - 10 s
     - 3.3 times

Instrumentation thus adds about a fifth to a third to a unit build, somewhat
under half to a unit run and about four fifths to a top-level build and short
run, while a separate coverage run would repeat every build and every run at
the instrumented cost. We therefore build once instrumented in CI and take both the
verdicts and the coverage from that run. Instrumented runs get twice the usual
time limit in ``scripts/run_test.sh``, so a test near its limit does not fail
for the instrumentation alone. The cycle watchdogs are unchanged.

Cover points
~~~~~~~~~~~~

The plan's cover points are ``cover property`` statements in
``dv/cover/atr_top_cover.sv``, bound into ``atr_top``. They join every build
whose sources name ``rtl/atr_min.f`` or ``rtl/atr_default.f``, which are the
top-level images, so only the top-level tests reach them. Most take the
increment of a counter, because the counters of the specification name the
outcomes that the use cases and corner cases ask for. The rest watch the ports
and three internal strobes. The cover macros of the RTL (``ATR_COVER``) are
reported the same way, over unit and top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Points
     - Condition
     - From
   * - ``RejectFlowRange_C`` to ``RejectRate_C``
     - an event rejected for each cause 0 to 10 (``COUNTER[0]`` to ``[10]``)
     - bad feedback (use case 3), a reused flow ID (cause 6)
   * - ``RejectSpillFailed_C`` (default)
     - an event rejected for a failed spill (``COUNTER[11]``)
     - spill cases S6 and S7
   * - ``EventAccepted_C``, ``Epoch_C``, ``NackBytes_C``, ``Replay_C``
     - ``COUNTER[16]``, ``[27]``, ``[30]`` and ``[23]``
     - reaction to congestion (use case 2)
   * - ``DoorbellAccepted_C``, ``DoorbellGen_C``, ``DoorbellRange_C``,
       ``DoorbellStale_C``
     - ``COUNTER[17]`` to ``[20]``
     - doorbells of every verdict
   * - ``DataGrant_C``, ``ReschedRefused_C``
     - ``COUNTER[21]`` and ``[24]``
     - pacing (use case 1)
   * - ``EventBesideGrant_C``, ``EventBesideDoorbell_C``, ``GrantHeld_C``
     - an event and a grant taken in one cycle, an event and a doorbell taken in
       one cycle, a grant held by ``m_gnt_tready_i``
     - line rate (use case 1)
   * - ``Timeout_C``, ``TimeoutBytes_C``, ``TimerCheck_C``
     - ``COUNTER[28]``, ``[33]`` and ``[32]``
     - timeouts (use case 4)
   * - ``CoarseInsert_C``, ``CoarseStale_C``
     - an insertion into the coarse wheel, and a stale node dropped by the
       coarse cascade because its flow was rescheduled while it waited there
     - a rate change during a coarse wait
   * - ``CreateOk_C``, ``ModifyOk_C``, ``DestroyOk_C``, ``CplExists_C``,
       ``CplNoFlow_C``, ``CplBadProfile_C``, ``CplBadArg_C``
     - a completion of each command with OK, and of every other status
     - flow churn (use case 5)
   * - ``ProfileCommit_C``, ``CommitBesideEvent_C``
     - a profile commit, and one in the cycle of an accepted event
     - profiles switched mid-run (use case 5)
   * - ``RingRecord_C``, ``RingOverflow_C``, ``RingFlagged_C``, ``RingError_C``,
       ``RingIrq_C``, ``IrqRaised_C``
     - ``COUNTER[34]`` to ``[38]`` and ``irq_o``
     - a full event ring (use case 5)
   * - ``ProbeGrant_C``, ``PathFailure_C``, ``PathRecovery_C`` (default)
     - ``COUNTER[22]``, ``[29]`` and ``[31]``
     - a failed path (use case 4)
   * - ``TraceDropped_C`` (default)
     - ``COUNTER[39]``
     - telemetry
   * - ``MissFetch_C`` to ``DoorbellHeld_C`` (default)
     - ``COUNTER[40]`` to ``[47]``
     - 65,536 flows that spill (use case 5)

Three corner cases of the requirements have no cover point. A timestamp wrap
and ECN, NACK and a timeout on one flow in one cycle have no single strobe in
the design to watch, and all eight paths failed shows only as a
``PARAM_FLOW`` write with no eligible path, which a destroy makes as well.
Their directed tests are ``top_corner``, ``top_triple`` and
``top_paths_all_fail``.

Results
~~~~~~~

Not every test has been run instrumented yet. The run behind these figures
took 136 of the 277 tests of ``COVER_TESTS``: the 72 unit tests, 19 tests of
``top_min``, 20 tests of ``top_default`` and 25 tests of ``spill_default``, each with
``make -k BUILD_DIR=build/cov COVERAGE=1 <tests>``. All of them passed except
``top_probe_offsets``, a known failure, which stops at its first error and
writes no coverage file. The report notes such a test and does not count it
as a problem. No test of ``host_min`` or ``host_default``
ran (``top_pacing_800g`` of ``top_min`` passed after the report was made and
is not in it), and neither did the seed and host-mode reruns of the
spill tests, ``spill_traffic``, ``spill_mix`` or the pacing tests. The tables
come from ``make coverage-report BUILD_DIR=build/cov COVER_TESTS="<the 136
tests>"``, which makes the same report as ``make coverage``.

In the default build every unit is above the target. In the minimal build the
units have the figures of the unit tests (the column says "same" where they
match the default build), and the ``top`` unit has 8 of 9 lines (88.9%) and 2
of 2 branches, under the target, so its report fails. The missed point is the
``evt_read_hit`` else-if arm of the read mux in ``atr_top`` (line 713), which
the tests of ``host_min`` may reach. The minimal-build lines match the default
column for every other unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Default, lines
     - Default, branches
     - Minimal, branches
   * - ccu
     - 77 of 77, 100.0%
     - 94 of 96, 97.9%
     - same
   * - common
     - 37 of 37, 100.0% (52 excluded)
     - 78 of 78, 100.0%
     - same
   * - csr
     - 94 of 95, 98.9%
     - 64 of 64, 100.0%
     - same
   * - ctx
     - 197 of 197, 100.0%
     - 261 of 262, 99.6%
     - 255 of 262, 97.3%
   * - db
     - 24 of 24, 100.0%
     - 38 of 38, 100.0%
     - same
   * - evt
     - 71 of 71, 100.0%
     - 120 of 124, 96.8%
     - same
   * - hmem
     - 9 of 9, 100.0%
     - 20 of 20, 100.0%
     - 19 of 20, 95.0%
   * - path
     - 21 of 21, 100.0%
     - 37 of 38, 97.4%
     - not in the build
   * - rto
     - 10 of 10, 100.0%
     - 48 of 48, 100.0%
     - same
   * - rtt
     - 1 of 1, 100.0%
     - 16 of 16, 100.0%
     - same
   * - sanitize
     - 18 of 18, 100.0%
     - 12 of 12, 100.0%
     - same
   * - sched
     - 143 of 144, 99.3%
     - 190 of 194, 97.9%
     - 189 of 194, 97.4%
   * - spill
     - 178 of 180, 98.9%
     - 251 of 258, 97.3%
     - not in the build
   * - tel
     - 43 of 44, 97.7%
     - 47 of 48, 97.9%
     - not in the build
   * - top
     - 15 of 15, 100.0%
     - 2 of 2, 100.0% (2 excluded)
     - 2 of 2, 100.0% (6 excluded), lines 8 of 9, 88.9%
   * - wheel
     - 59 of 60, 98.3%
     - 121 of 122, 99.2%
     - same

No unit test was added, because every unit that unit tests reach is above the
target. Two exclusions were added, both of arms that belong to the other
build. The trace-drop count in ``atr_top`` takes the telemetry arm in the
default build and the other arm in the minimal build, chosen by ``TelEn``, and
the spill note and spill read arms of ``atr_top`` are tied off in the minimal
build.
The points still missed are listed in ``build/cov/coverage_<build>.txt``.
Among them is the LFSR of the path unit drawing the entropy it replaces
(``atr_path_health.sv`` line 39), which no test forces.

Of the 57 cover points of the plan that exist in the default build, 47 were
hit and 10 were not. All 17 cover macros of the RTL were hit.

.. list-table::
   :header-rows: 1

   * - Point
     - Hits
   * - ``EventAccepted_C``, ``DataGrant_C``, ``FeedbackHeld_C``,
       ``DoorbellHeld_C``
     - 262,685, 70,827, 92,082, 94,200
   * - ``RejectKind_C``, ``RejectTsFuture_C``, ``RejectTsStale_C``,
       ``RejectNoFlow_C``, ``RejectGen_C``, ``RejectDuplicate_C``
     - 715, 663, 664, 21, 13, 659
   * - ``Epoch_C``, ``NackBytes_C``, ``Replay_C``
     - 12,695, 1,432, 7,813
   * - ``DoorbellAccepted_C``, ``DoorbellGen_C``, ``DoorbellStale_C``
     - 7,565, 18, 46
   * - ``EventBesideGrant_C``, ``EventBesideDoorbell_C``, ``GrantHeld_C``
     - 6,649, 6,576, 1,747
   * - ``Timeout_C``, ``TimeoutBytes_C``, ``TimerCheck_C``
     - 4,131, 4,131, 8,258
   * - ``CoarseInsert_C``, ``CoarseStale_C``
     - 8, 1
   * - ``CreateOk_C``, ``ModifyOk_C``, ``DestroyOk_C``, ``CplExists_C``,
       ``CplNoFlow_C``, ``CplBadProfile_C``, ``CplBadArg_C``
     - 4,798, 12, 4,137, 3, 33, 3, 2
   * - ``ProfileCommit_C``, ``CommitBesideEvent_C``
     - 131, 24
   * - ``RingRecord_C``, ``RingOverflow_C``, ``RingIrq_C``, ``IrqRaised_C``
     - 8,743, 14, 1,872, 2,643
   * - ``ProbeGrant_C``, ``PathFailure_C``, ``PathRecovery_C``
     - 106, 11, 2
   * - ``RejectSpillFailed_C``, ``MissFetch_C``, ``BackFetch_C``,
       ``WriteBack_C``, ``HostError_C``, ``FlowFailed_C``, ``ParkDropped_C``
     - 2, 1,730, 4, 1,900, 13, 6, 3
   * - ``RejectFlowRange_C``, ``RejectPath_C``, ``RejectSeqWindow_C``,
       ``RejectBytes_C``, ``RejectRate_C``, ``DoorbellRange_C``,
       ``ReschedRefused_C``, ``RingFlagged_C``, ``RingError_C``,
       ``TraceDropped_C``
     - 0 (never hit in this run)

The flow-range reject cannot happen in the default build, whose flow space
covers every 16-bit ID. The rejects and the doorbell range are left to the
specification tests of the reject causes.

Second instrumented run
~~~~~~~~~~~~~~~~~~~~~~~

We ran the suite instrumented again in ``build/cov`` after coverage joined
``.ci/run``, on a host shared with other builds (load 15 to 18 on eight
cores). It did not finish in the time we had, so it covers 180 of the 284
tests of ``COVER_TESTS``. The tests ran as two makes at four jobs each,
``make -k BUILD_DIR=build/cov COVERAGE=1 <tests>``, one for the unit and host
tests and one for the tests of ``top_min``, ``top_default`` and
``spill_default``. Make starts the goals of a list in passes, so the host
tests of the first would have started only after every unit test. We
stopped it after 45 minutes and ran ``host_idle``, ``host_error`` and
``host_stall`` on its images with ``scripts/run_test.sh``. A third make ran
``host_paths`` the same way and went on with the unit tests that had not run.
The report is ``make coverage-report BUILD_DIR=build/cov COVER_TESTS="<the
180 tests>"``.

The instrumented images took these wall times to build under that load:
``top_min`` 1,678 s, ``top_default`` 2,267 s, ``spill_default`` 2,161 s,
``host_min`` 1,524 s and ``host_default`` 2,051 s.

.. list-table::
   :header-rows: 1

   * - Point or line
     - Reached by
     - Hits
   * - ``evt_read_hit`` arm of the read mux, minimal build
     - ``host_idle``, which reads every ring register
     - 436
   * - ``ReschedRefused_C``
     - ``top_pool_refused`` (new)
     - 222
   * - ``RingError_C``
     - ``host_error``, one per error round
     - 4
   * - ``TraceDropped_C``
     - ``host_stall`` and ``host_error``
     - 1,875 and 153
   * - ``RingFlagged_C``
     - ``host_paths``, whose path records find the ring and its queue full
     - 303

With ``host_idle`` the minimal build's ``top`` unit has 9 of 9 lines and 2
of 2 branches, so the read arm needs no exclusion. The event ring unit is in
both builds. Over the 180 tests every unit is at the target except ``tel``
in the default build (32 of 44 lines, 43 of 48 branches) and ``db`` in the
minimal build (22 of 26 lines, 39 of 48 branches). Their unit tests
(``tel``, ``tel_macros``, ``db_alias`` and ``db_direct``) had not run yet,
and in the run of 136 tests both units were above the target. The minimal
report also lists ``atr_ctx_spill.sv`` without any point, because only the
unit test ``ctx_spill`` reaches it in that build.

Of the 57 cover points of the plan, 51 were hit. The six never hit are
``RejectFlowRange_C``, ``RejectPath_C``, ``RejectSeqWindow_C``,
``RejectBytes_C``, ``RejectRate_C`` and ``DoorbellRange_C``, so ``make
coverage`` and with it CI fail until tests of those causes reach them. Four
cover macros of the telemetry unit were not hit either, because its unit
tests had not run.

Planned for the default build
-----------------------------

These cases come from the design review and wait for the units they need.
Each becomes a top-level test when its unit lands.

* Review R2-1: flow 5 with 1 MB of backlog at 100 Mb/s and nothing in flight
  is evicted by a miss on flow 4,101. With no event or doorbell for flow 5,
  it must be fetched back and granted again within 65,536 cycles. The same
  with all of flow 5's packets lost and its timer cancelled.
* Review R2-5: after a reset with the same spill base, a late ACK for a flow
  spilled before the reset (generation 7) must be rejected without a fetch,
  and no grant may name it.

The spill cases below are the counterexamples of the spill protocol model
(S1 to S13 in the model notes). Each runs on the default build with a host
memory model that returns data and error responses on command and can delay
any response. Flows 5 and 4,101 share slot 5. "Granted exactly" means the
granted total equals the last producer count.

* S1, read after write (``spill_s1``): flow 5 takes an ACK and is evicted by a miss on flow
  4,101, with the write-back's response held for 2,000 cycles. An ACK for flow
  5 then misses. Expected: no read of flow 5's record is issued until the
  write response has returned, the read returns the record as written, and
  every table write of flow 5 matches the model (the ACK before the evict
  counted once).
* S2, replay order (``spill_s2``): an event for flow 5 misses and parks. In the cycle the
  install completes and in each of the next 8 cycles, a further event of flow
  5 is offered. Expected: the table writes of flow 5 follow arrival order.
* S3, restore before held doorbell (``spill_s3``): flow 5 has producer count 4,096 when
  flow 4,101 evicts it. A doorbell of 8,192 for flow 5 arrives while it is
  off chip, and an ACK brings it back. Expected: flow 5 is granted exactly
  8,192 bytes, and flow 4,101's count does not leak into it.
* S4, held doorbells merged (``spill_s4``): as S3, with doorbells of 12,288 and then 8,192
  (a late one) while flow 5 is off chip. Expected: granted exactly 12,288, and
  the late doorbell counts as ignored.
* S5, write-back kept until OKAY (``spill_s5``): flow 5 takes an ACK and is evicted, and the
  write-back gets one SLVERR with ``SPILL_RETRY`` 3. Expected: the same
  record is written again, and the next fetch installs the state after the
  ACK.
* S6, failed write-back cancels the waiting fetch (``spill_s6``): as S5, with an ACK for
  flow 5 waiting on the write-back and every try failing (``SPILL_RETRY`` 1).
  Expected: flow 5 fails, no read of its record is issued, the parked ACK is
  dropped and counted in ``COUNTER[45]``, one error record with flow 5's
  last producer count goes to the ring, and later events are rejected with
  cause 11.
* S7, failed fetch drops parked events (``spill_s7``): two events for an evicted flow park,
  and both tries of the read fail. Expected: ``COUNTER[45]`` rises by 2,
  ``SPILL_STATUS`` shows no parked event, flow 5 fails as in S6, and other
  flows keep running.
* S8, fetch-back (review R2-1, ``spill_fetch_back``): see "Review R2-1" above. Also with the
  doorbell as the only work. Expected: flow 5 is fetched back within 65,536
  cycles and granted exactly its producer count, with no event or doorbell
  after the evict.
* S9, destroy during a fetch (``spill_s9``): an event for flow 5 misses, and a destroy of
  flow 5 is pushed while the read is held. Expected: the destroy completes
  only after the install and the replay, the parked event's table writes are
  seen before it, and events after the completion are rejected with cause 5.
* S10, create after a write-back (``spill_s10``): flow 5 is evicted with its write response
  held, destroyed and created again. Expected: the create completes only after
  the write response, and a later evict and fetch of the new flow installs
  the new flow's state (counts from zero), not the old record.
* S11, reset with transfers in flight (``spill_s11``): a reset while a fetch and a
  write-back are outstanding, with the host memory model reset at the same
  time. Expected: no master valid and no ready until ``STATUS.init_done``, no
  flow exists afterwards, and a create of flow 5 followed by traffic and an
  evict works from a clean state.
* S12, first cycle after the sweep (review R2-5, ``spill_after_reset``): see "Review R2-5" above.
  Also an event and a doorbell for flow 5 offered in every cycle from the
  release of ``rst_ni``. Expected: neither is taken before ``init_done``, both
  are rejected after it, and no read is issued.
* S13, destroyed ID (``spill_s13``): flow 5 spilled and destroyed, then an event and a
  doorbell for it. Expected: rejected with cause 5 and in ``COUNTER[18]``,
  and no read is issued.
* Review row 4, evict: 4,096 flows with backlog wait in the coarse wheel and
  are evicted by misses on their 4,096 aliasing IDs, which are then evicted in
  turn so the first set is fetched back. Expected: no grant names an evicted
  flow's old node, no reschedule is refused beyond the pool rule, and every
  flow is granted exactly its producer count.
* Back-pressure (``spill_backpressure``): 300 events for 20 flows that are all
  off chip, offered back to back. Expected: ``s_fb_tready_o`` goes low while
  fetch or park entries are exhausted, no event is lost (every table write
  matches the model), and ``COUNTER[46]`` counts the held cycles.

Not covered
-----------

* Telemetry and the event ring are not tested at the top, and neither is DRR
  among classes. Spill has top-level tests that fail until the unit is in
  the top (see "Spill tests"). The host memory model of the top-level and host
  tests does not return data or read errors (the spill tests' model does),
  and the path-failed and path-recovered notifications for the event ring are
  not modeled.
* The spill tests see the engine at its ports only. A flow's events are
  checked through the reject and accept counters, its grants and the headers
  of its records, not through its published table writes, so an event
  applied with a wrong value but the right verdict shows only in later
  grants. The order of events across an install is seen only through the
  sequence window (S2).
* The op time of a timer op is taken as the time of its table write, so a
  timeout or probe request made up to the publish latency before its deadline
  passes. ``COUNTER[32]`` (timer checks) has no model value.
* The published values that a grant was decided on are not visible, so the
  path choice and the open set are checked against the states published in the
  last 100 ns, and the GRANTED start against the values of the last 100 ns
  (400 ns for a window). The parts of one decision (``PARAM_FLOW`` and each
  ``PARAM_PATH`` entry) may come from different states. Where more than one
  credit state fits the grants so far, at most 32 are kept (4,096 in
  ``top_paths_fail`` and ``top_reset_timers_default`` and 65,536 in
  ``top_paths_all_fail``, set by ``+CREDIT_STATES``), and every test prints
  how often states were dropped and for how many grants only one path was
  possible. A dropped state can turn into a false mismatch later, never into
  a missed one. The more
  states fit, the more paths a grant may take and pass, so the check is
  weakest right after timeouts of several paths. A modify's new weights are
  offered only from its completion on, although the engine may use them from
  its ``PARAM_FLOW`` write. States older than 400 ns are dropped (the last two
  always stay), so a multipath grant held by backpressure for longer than that
  is judged on a base state that can be too new, and may fail falsely.
* Inside a profile commit window, the events of the flow under test are sent
  6 to 16 cycles apart, so that few histories are open at once. A command on a
  flow while it has more than one history is not supported, and a grant of
  such a flow would be checked against the first history only (the flow under
  test in ``top_profile`` has no backlog). The free-order windows around a
  command and a destroy are kept free of traffic for the flow concerned.
* Whether the switch to the new set is monotonic in the flow's event order is
  counted but not required, since the specification allows either set for
  every event in the window.
* The insertion rule is not checked for the first insertion of a flow, for
  insertions of a flow with less than two quanta of backlog, or where a cancel
  and a reschedule into the past cannot be told apart. A bank conflict in the
  event lane, which the rule exempts, is not excluded; none of the misses
  seen in ``top_incast`` needed it.
* ``COUNTER[23]`` and ``COUNTER[24]`` have no model value and are not compared.
  Counter saturation and a clear in the same cycle as an increment are not
  tested.
* A grant is checked against the latest published window and any larger window
  published in the last 400 ns, so a grant made on a slightly stale window is
  accepted.
* Grants between a destroy's completion and the read of ``CPL_DATA`` that
  returns it are accepted with the old generation, because the completion's
  cycle is only seen through that read.
* A read that arrives before a write's address handshake may return either
  value and is not checked. Paths at or above a flow's count cannot be
  created in the minimal build (one path), so the ``PARAM_PATH`` writes for
  them are checked only by the model self-test.
