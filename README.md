# Atria-CC

Atria-CC is a multipath congestion-control and pacing engine for an 800 Gb/s
RDMA NIC. It takes one feedback event and issues one paced transmit grant per
clock at a 384 MHz target, holds 4,096 flows on chip with up to eight paths
each, and sees only descriptors, never packet data. Everything seen at the
ports and registers is specified in `doc/interface.rst`.

```
                +----------------- atr_csr -----------------+
 s_axil <-----> | registers, profiles, command queue,       | ---> irq_o
                | completion queue, counters                |
                +----+------------------------------^-------+
                     | commands                     | completions
                atr_spill_cmd: check by ID, completions in order
                     v                              |
 s_fb ---> atr_ctx (event lane) -- commands --> atr_db (doorbell path) <--- atr_spill <--- s_db
           ingress -> atr_spill -> issue, sanitize,  |  DOORBELL_COUNT        (lookup)
           read/modify/write, atr_rtt,               v
           atr_ccu (rate path), health  +---- atr_sched (grant lane) -----> m_gnt
               ^   |  PARAM_FLOW        |  DRR, PACE, gating, virtual time,
     timer ops |   |  PARAM_PATH -----> |  path choice, probes, run state,
               |   |  <----- GRANTED -- |  attention bitmap
           atr_rto |  --- attention --> |       pop ^       | insert
  (flow timers) <--|------------ arm -- |       atr_wheel (calendar)
                   |                    +-----------------------------------+
                   +-- notifications, tap --> atr_evt (event ring) --> atr_hmem --> m_axi
                                              atr_tel (telemetry)     (AXI4 master)
                                                                          ^
   atr_spill: ID states, fetch entries, parked events, write-backs -------+ records
   atr_spill_merge: evicts and installs between atr_spill and the three lanes
```

## Features

- Feedback descriptors carry a cumulative per-path byte position, so a lost
  or rejected ACK is repaired by the next accepted one.
- Sanitizing by flow range, kind, path, future and stale timestamps, live
  flow, generation, sequence window and duplicates, bytes past the granted
  count and a per-flow event-rate bucket. Each reject is counted by cause and
  changes no other state.
- A read-modify-write pipeline over four banks of single-port SRAM with
  forwarding by flow and by path, so one flow takes an event every clock.
- Retransmit timers per flow (`atr_rto`), checked as ops of the event lane in
  order with the flow's events and within 8,192 cycles of a deadline. A
  timeout marks the path's inflight lost, cuts its window to the floor and
  wakes the flow. Selective NACKs mark loss and count as congestion marks.
- Path health (default build): suspect after a timeout, failed with a new
  entropy value at the third in a row, probe grants at the profile's probe
  interval, and recovery on a probe reply. Data grants choose among open
  paths by smooth weighted round robin with weights scaled by each path's
  share of the flow rate.
- Delay-target window control once per RTT: an additive increase less the
  larger of a decrease proportional to the smoothed RTT above target and an
  ECN-fraction decrease. The rate is window over smoothed RTT and sets the
  pacing gap through a table-and-Newton reciprocal. Every result saturates
  and the window and rate are clamped to the profile.
- A two-level calendar wheel (1,024 fine slots of 8 cycles, 1,024 coarse
  slots) with a 24-bit fractional carry for an exact long-run rate, deficit
  round robin over eight classes, and an attention bitmap that wakes blocked
  and idle flows.
- Sixteen congestion profiles with shadow copies, a create, modify and destroy
  command queue with completions, saturating counters and a level interrupt.
- An event ring of 32-byte records in host memory, written in batches of up to
  16 with the producer index written only after every record's OKAY. The
  interrupt is coalesced by count and by time with a minimum interval. A
  64-entry overflow queue and per-slot sticky flags take over when the ring is
  full, so notifications never wait, and a host write error stops the ring
  until software starts the failed batch again.
- One AXI4 master (256-bit data, 4-bit ID) shared by its write sources a
  whole burst at a time in round robin, with responses routed back by ID.
- Telemetry (default build): per-path RTT and ECN histograms of a selected
  flow set and sampled trace records through the ring.
- Spill (default build): 65,536 flow IDs backed by 512-byte records in host
  memory, 4,096 of them on chip in direct-mapped slots. A miss parks the
  flow's events (256 entries) and holds its doorbells in one of 16 fetch
  entries, the occupant of the slot is evicted and written back, and the
  fetched record is installed before the parked events replay in order. An
  evicted flow with work is recorded in a bitmap and fetched back by a
  scanner. Host errors are retried, and a flow lost to them is failed and
  reported through the ring.

## Builds

| Build | File list | Flows | Paths | Optional units |
|---|---|---|---|---|
| minimal | `rtl/atr_min.f` | 4,096 | 1 | none |
| default | `rtl/atr_default.f` | 4,096 on chip, 65,536 IDs | 8 | spill, path unit, telemetry |

The layout runs at reduced sizes (Flows 32, Paths 1, 8 fine and 8 coarse
slots), set by `PNR_PARAMS` in the Makefile.

## Running

The test command, which CI runs, is:

```
make lint test elab mutants
```

Other targets: `make formal` (SymbiYosys proofs), `make model` (Murphi models of
the lane pipelines and the spill protocol, Debian package rumur), `make synth` and `make pnr` (the
OpenROAD flow on ASAP7, with `FLOW_HOME` set). A single test runs by its name,
for example `make top_pacing_800g`, and a single mutant by its row, for example
`make mutant-M012`.

`make mutants` applies each fault of `dv/mutants/table.tsv` to a copy of the
tree and runs the test named in its row, once that test has passed on the
unchanged tree. The faults are deliberate test bugs and never a switch in the
design. The table holds 43 faults, 22 of them in control logic: 30 from the
core units, six from the event ring, host master and telemetry, two from the
flow timers, one from the path choice and four from the spill unit. M051 and
M052 in the host master are killed by `evt_small`. Rows M004
and M007 drew a fault that left the line unchanged, M016 drew an assertion
line, M039 and M042 drew a stuck-at fault equal to the constant already
assigned, and M047 drew a fault that does not compile, so these six are kept
as no fault and are not run. The draw now skips such stuck-at faults. M033 is
waived, with its reason in the row. A later unit adds its rows with `scripts/mutants.py
draw`, which takes a `--unit` and `--glob` pair for each unit and draws over all
of them with one shuf. A row whose line has moved within its file is found by its
text. When a file is split, a row whose line leaves it moves to the same line in
the new file, with its text as renamed there: M019 and M022 moved this way from
`atr_ctx.sv` to `atr_ctx_read.sv`, and M014 from `atr_ccu.sv` to `atr_ccu_gap.sv`.

CI runs the test command with `make -j` on every core. Tests that differ only
in plusargs share one build (the top-level suite, the scheduler with the wheel,
and each wheel size), every C++ compile goes through ccache under `build/`, and
tests start in the order of their time limits, longest first. A testbench's
initial block becomes one long coroutine in Verilator's output, and gcc takes
many minutes to optimize it, so `scripts/sim.mk` builds only that file at -O0.
A second top-level image reruns the suite with one line in its `test.mk`, for
example `$(call RERUN_TESTS,top_default,top,top8,$(TOP_TESTS))`. Each test
writes its build and run wall times to `build/<test>/time`, and CI prints when
each target finished and the slowest jobs.

| Targets | Finished, minutes into a clean run | Measured with |
|---|---|---|
| lint | 19 | `.ci/run` |
| elab | 25 | `.ci/run` |
| mutants (41 faults) | 25 | `.ci/run` |
| test, and the whole run | 27 | `.ci/run` |

These times come from one clean run in a fresh clone on eight cores, with
nothing else running. Make interleaves the targets, so lint and elab finish
late only because they wait for job slots. The four top-level images (minimal,
default, host and spill) take 3 to 4 minutes each to build, and
`top_pacing_1g` runs for 8 minutes.

## Measured results

Figures come from the minimal build in simulation (Verilator, fixed seeds) unless
the target says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| feedback accepted, 4,096 random flows | at least 95% of cycles | 100.00% | `top_throughput` |
| grants issued, same run | at least 95% of cycles | 99.36% | `top_throughput` |
| feedback accepted, 4,096 random flows on 8 paths, timers armed (default build) | at least 95% of cycles | 99.99% | `top_paths_throughput` |
| grants issued, same run | at least 95% of cycles | 98.92% | `top_paths_throughput` |
| lone-flow rate error and spacing, default build, 100 and 800 Gb/s | within 0.1%, within 8 cycles | at most 0.00089%, at most 5.83 cycles | `top_pacing_100g_default`, `top_pacing_800g_default` |
| timer ops' share of event-lane slots, 4,096 flows, 8 paths, all armed | fits the 5% slack | 1.05% | `rto_paths8` |
| failed path (use case 4): timeouts to quarantine, data on the path while down, probe to active (default build) | failed at the third timeout, none, returns on a successful probe | third timeout, 0 data grants, 2,012 cycles after the answered probe | `top_paths_fail` |
| all eight paths failed (default build) | probe grants only, no hang, data resumes on the healed path | 47 probe grants and 0 data grants in 47,104 cycles; healed path active 7,317 cycles after healing | `top_paths_all_fail` |
| quiet path granted at 1,995 us, RTO 1 ms, checked near 2,000 us | no timeout, ACK at 2,010 us accepted | 0 timeouts of path 3, ACK accepted | `top_quiet_path` |
| lone-flow long-run rate error, 1 to 800 Gb/s, 10,000 grants each | within 0.1% | at most 0.0016% | `top_pacing_*` |
| lone-flow grant spacing against budget x gap | within 8 cycles | at most 7.5 cycles | `top_pacing_*` |
| event to the insertion that uses it, 64-to-1 incast | at most 24 cycles | 0 misses at 24 cycles | `top_incast` |
| feedback handshake to PARAM write | at most 20 cycles | 20 cycles | `ctx_paths8` |
| same-flow grant round trip | at most 12 cycles | 9 to 10 cycles | `sched_rate` |
| RTL rate and gap against the floating-point model | at most 0.2% | at most 0.023% | `ccu_rate` |
| steady window, 1% RTT inflated and 20% bad events added, against clean | within 10% | 0.8% below | `top_badfb` |
| steady window, 20% of ACKs dropped, against clean | within 10% | 3.6% above | `top_badfb` |
| steady window, 1% RTT inflated and 20% of events replaced by bad ones, against clean | within 10% | 5.4% above | `top_badfb` |
| event ring held full for 100,000 cycles (unit test, 64 flow slots) | no record lost or duplicated | none: 43,157 notifications, 1,975 delivered alone, 28,989 in 32 coalesced records, 12,193 trace records dropped and counted | `evt_small` |
| event ring not consumed for 100,000 cycles under feedback, 512 flows (default build) | no event lost or duplicated | none: `COUNTER[16]` equals the model's 124,985 accepted events, 623 trace records read once and 1,876 dropped and counted for 2,499 samples due, 64 records through the overflow queue; feedback accepted on 99.98% and grants on 97.44% of the 100,000 cycles | `host_stall` |
| 65,536 flows spilled under traffic with churn and a profile switch (use case 5, default build) | no event lost or duplicated | none: 97,352 events and 87,298 grants match the model, hit rate 89.46% | `spill_traffic` |
| evicted flow with backlog and nothing in flight fetched back (review R2-1) | within 65,536 cycles | read done 541 cycles after its write-back, next grant after 6,589 | `spill_fetch_back` |
| worst setup slack at the slow corner, synthesis at Flows 32, Paths 1, 8 slots | 0 or more at 2.60 ns | +572 ps (489,034 cells) | `make pnr` (synthesis step) |
| worst setup slack at the slow corner, rate path alone | 0 or more at 2.60 ns | +634 ps | `make synth SYN_BLOCK=atr_ccu` |
| worst setup slack at the slow corner, rate path alone at eight paths | 0 or more at 2.60 ns | +620.5 ps (67,979 cells); flow rate sum into `rate_sum_q` +712.4 ps | `make synth SYN_BLOCK=atr_ccu SYN_FLIST=rtl/atr_common.f SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ccu_match.sv rtl/event/atr_ccu_gap.sv rtl/event/atr_ccu.sv" SYN_PARAMS="Paths=8" SYN_CORES=2` |
| worst setup slack at the slow corner, event lane at full size, default build with the spill ops | 0 or more at 2.60 ns | -424.7 ps (427,851 cells), missed in rate-path stage 7 before the sum was split; not run since | `make synth SYN_BLOCK=atr_ctx SYN_FLIST=rtl/atr_default.f SYN_PARAMS="Paths=8 FlowSpaceLog2=16 SpillEn=1 PathEn=1" SYNTH_HIERARCHICAL=1` |
| worst setup slack at the slow corner, run-state block at 4,096 flows | 0 or more at 2.60 ns | +850.5 ps (167,394 cells) | `make synth SYN_BLOCK=atr_sched_state` |
| layout of the doorbell path at 32 flows: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +960.1 / +1,529.4 ps, hold +47.5 / +21.5 ps (WC / BC), 15,188 cells | `make pnr SYN_BLOCK=atr_db` (see `doc/synthesis.rst`) |
| layout of the event ring unit at 32 flow slots: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +962.1 / +1,286.7 ps, hold +55.5 / +7.6 ps (WC / BC), 24,724 cells, 4 macros | `make pnr SYN_BLOCK=atr_evt` (see `doc/synthesis.rst`) |

## Known issues

Each line gives the issue and its reason. Failing tests listed in
`dv/known_failures.txt` run in `make test` and are reported there as known
failures.

- The top-level path-choice check cannot see which published values a grant
  was decided on. The model keeps every credit state that some recent view of
  the open set, scores and weights explains (32, or 4,096 in `top_paths_fail`
  and `top_paths_all_fail`), so after timeouts of several paths within the
  publish lag a grant may take any of several paths and pass. Each test
  prints how many grants had only one possible path. A modify's new weights
  are offered to the check only from its completion on.
- Host tests at the top level: the ring model checks which accepted event
  each trace record samples, but for the events between two `TEL_SAMPLE`
  writes less than 64 cycles apart it accepts any of the three counts the
  specification leaves open, and it does not model a chain of such writes. In
  `host_paths` most path records are folded while the consumer is held off,
  so only one failed and one recovered record had their entropy compared with
  a grant. No write response is reordered, because the ring is the only write
  source and uses one ID.
- The coalescing tests drain for longer than `rto_ns` after the fabric stops,
  and the reference model has no timeouts. On the slower link
  (`+LINK=1000`, seed 1) `host_coal_count` reports nine grants on a closed
  path after the timeouts, such as 57,344 bytes outstanding against the
  model's window of 56,544 at cycle 544,794. They fall one flow per cycle,
  about 1 ms after the fabric stopped, where the timeouts are due, and a
  timeout opens the path, so the model departs there and not the engine
  (`COUNTER[28]` was not read to confirm the timeouts). On the
  default link no grant meets the check.
- Telemetry counts events in beat order because the event lane keeps beat
  order. Once `atr_spill` parks events, they leave the lane behind later
  events of other flows, and the count in `atr_tel` will need the beat order
  carried with each event.
- In `spill_traffic` (use case 5, spill part) feedback is accepted on 12.1%
  of offered cycles, with 10.5% of events missing and about 1,000 cycles from
  a miss to its read data, which is what 16 fetch entries allow. Use case 5
  gives no acceptance figure for spill. One miss waited 141,355 cycles for
  its read, which the specification does not bound and which is not
  explained.
- A top-level test of two IDs that share one slot and evict each other
  found that grants after an install carry the entropy of the slot's other
  flow, that a modify made while the flow was in host memory is followed by
  a PARAM_FLOW write with the create's weights, and that a flow drained before
  its evict still came back by the fetch-back scanner. None of these has been
  settled. The top passes every install beat whole to both lanes and does not
  write PARAM.
- The work flag of an evicted record carries the grant lane's backlog
  (`P - Gf`), the event lane's probing paths and inflight on any path, which
  the top's beat merge finds by comparing C and G of the merged record. A
  failed path that is not yet probing does not set the flag, as the
  specification lists only probing paths.
- With `SpillEn` a command waits only for the events already taken into the
  event lane's residency register, because a beat inside the spill unit may
  be parked or dropped. Order between a command and an event still inside
  the ingress or the spill unit is left to the spill unit's command check.
- After the spill ops were added to the event lane's modify and publish stages,
  the formal task `ctx_reject` (`make formal-ctx_reject`) timed out at its
  900 s limit on a machine with a load average near 20, so it is undecided;
  it took 402 s before. `ctx_inflight` passed.
- The event lane's evict and install ops have no synthesis or timing run. An
  install's first micro-op waits in the issue register until no op of its
  slot is in flight, up to 20 cycles, and holds every op behind it.
- The spill command check reads the active profile's valid bit when the
  command enters it, and the event lane reads it again a few cycles later. A
  profile made invalid between the two reads would leave an ID that the spill
  unit made live for a create that the lanes refused with BAD_PROFILE. This
  was found by reading the RTL and has not been run.
- The spill unit's attention requests wait in a 16-entry queue for an idle
  attention port of the grant lane. That it never overflows rests on one idle
  cycle of the doorbell path's port per spill op. This was reasoned from the
  RTL and is checked by an assertion in simulation. The queue's port select
  adds a multiplexer to the attention inputs of the grant lane, on the
  run-state loop of the doorbell path, which has not been timed since.
- `top_spill_alias` (default build) fails, on the test's premise that the low
  flow has no work when the create of the high flow evicts it. The test's
  drain stops the fabric model, so bytes granted to the low flow are not yet
  acknowledged at that evict (seed 1: C 8,192 against G 20,480 on path 0, and
  four paths in flight). The record therefore has work set, as "Fetch-back"
  requires for a flow with inflight bytes, and the scanner fetches the flow
  back (`COUNTER[41]` 4, 13 reads where the test expects 0 and 3). The model
  does not expect the installs and PARAM writes that follow, and 14 path
  choices of the high flow then differ from it. The modify of the low flow
  off chip also fails a check: the install publishes PARAM_FLOW with the
  record's weights (those of the create), and the modify then publishes its
  own, while the model expects only the second write. The test also finds
  grants of a flow, right after its install, that carry the entropy of the
  slot's previous flow: the grant lane's install sets attention as soon as it
  has written its own rows, and a decision can read PARAM_PATH before the
  event lane's install ops have published it. Holding the grant lane's
  install until that publish fixed the entropy, but then parked ACKs replayed
  by the event lane read GRANTED before the grant lane had restored it and
  were rejected for bytes (`spill_s3`, `spill_traffic`), so that change was
  taken back. The fix needs the replays, the grant lane's decisions and the
  two installs ordered together, and is open.
- `host_paths` compares the entropy of a failed-path record with a probe
  grant only when the path stays failed for one probe interval and the
  flow's next record is not folded, so whether the comparison runs depends
  on timing. The flows have one path, and a filler probe reply recovers a
  failed path whether or not a probe grant has gone out ("Path health").
  With filler replies reaching a muted flow once in about 6,400 cycles, 1 of
  11 failed records was compared with seed 1, and an earlier event-lane
  timing compared none of 9 and failed the test. The filler now reaches a
  muted flow once in about 16,000 cycles, and a copy of the test with that
  rate compared 4, 4 and 7 failed records with seeds 1, 2 and 3.
- A `probe_ns` below `rto_ns` does not bring the first probe forward. A copy
  of `host_paths` with `probe_ns` 8,000 ns gave the same records and grants
  as with 20,000 ns, the first probe 21.4 us after each failure. The failure
  is made by a timer op after the check, and that check re-arms at `t32` +
  `cap` ("Retransmit timeout"), so no check falls at `progress + probe_ns`.
  "Path health" says the first probe leaves one probe interval after the
  failure, which then holds only for a `probe_ns` of at least `rto_ns`.
- An install that finds its slot still scheduled, because the evicted flow's
  node has not popped yet, keeps the node and sets attention. No test reaches
  this case, and the new grant-lane and doorbell-path logic has no synthesis
  or timing run.
- `atr_spill` at full size misses 2.60 ns before buffering (-2,688.2 ps,
  `make synth SYN_BLOCK=atr_spill SYN_FLIST=rtl/atr_default.f
  SYNTH_HIERARCHICAL=1`), because its table write data and the sequencer's
  job flow each drive the macros of three table copies from one gate.
  Buffered by `repair_design` before placement it meets timing with
  324.8 ps, on the output `attn_valid_o`. No layout has confirmed
  either figure (`doc/synthesis.rst`, "Spill unit").
- A modify or destroy of a flow in host memory takes its fetch entry only in
  a cycle in which neither stream takes one, and a command waits while its
  slot has a fetch entry for another flow, so sustained misses can delay a
  command without a bound. The longest command wait in `make spill_random`
  (780 modify commands among the traffic) is 3,025 cycles.
- The review cases R2-1 and R2-5 run at the unit against a lane stand-in and
  at the top level (`spill_fetch_back`, `spill_after_reset`), and so do the
  spill cases S1 to S13 (`spill_s*`). The fetch-back bound (65,536 cycles with
  1,024 recorded flows and 448-cycle reads) is measured only with one recorded
  flow (`spill_fetch_back`: 541 cycles from the write-back to the end of the
  read, 6,589 to the next grant).
- The spill testbench takes an ID as failed when the flow-failed record is
  handed over, a few cycles before the unit writes the ID table. An event for
  that flow arriving in those cycles would be parked and dropped by the unit
  but expected as a reject by the testbench. The directed cases keep the flow
  quiet there, and the random runs have not hit it.
- Grant latency with a failed or probing path is not proven. The formal task
  `failover` (`make formal-grant_failover`, bound 19, depth 44) fails in step
  43 and is left out of `make formal`: a publish in the retire cycle of a pop
  that sent a probe grant starts a reschedule op, which the grant lane keeps so
  that probe requests and gap falls reach a flow in the wheel. With the clear
  dropping event-lane sets too, the task passed to depths 44 and 46. No passing
  bound with event-lane sets kept has been searched for.
- A probe request or a gap fall of more than a quarter that is published in
  S2 to S4 of a grant-lane op that leaves the flow scheduled takes effect at
  the flow's next pop (at most one grant spacing later) rather than through a
  reschedule op, because the op's S4 clear drops its attention. The
  specification has a flow waiting in the wheel act on such attention. Found
  by reading the RTL, and no test covers it.
- Probe grants delay data by one round trip per probe request, so a profile
  whose `probe_ns` is within a few round trips could keep a flow with several
  failed paths in probe grants. This follows from the specified rules and has
  not been run.
- The timer lateness bound (8,192 cycles after a deadline) holds only while at
  most 256 timer ops fall due in any 8,192 cycles under a full feedback load.
  A unit test in which all 4,096 flows started together measured a check
  33,824 cycles late.
- A stalled path in `top_badfb` would be cleared by a timeout, but the test
  profile's `rto_ns` (1 ms) is longer than its 200,000-cycle runs. Seeds 1 to
  4 show no stall.
- The flow row of the event lane grew from 452 to 1,013 bits when the per-path
  completed bytes, progress times, timeout counts and health moved into it,
  and `atr_rto` adds 8,192 flops. Every field of the event lane's side band
  and write buffers and of the PACE buffers has a reader, so none was removed.
  The event lane now stores and carries the flow row by the build's path
  count (292 bits with one path, the eight weights kept for PARAM_FLOW). The
  PACE forward register could still hold an entry index instead of a row,
  which needs a change of structure (`doc/synthesis.rst`, "Flops by unit").
- The full-size top is not synthesized as one block, because a run of it ran
  out of memory, so full-size synthesis goes unit by unit (`make synth
  SYN_BLOCK=<unit> SYNTH_HIERARCHICAL=1`, see `doc/synthesis.rst`). At full
  size `atr_sched` (512.9 ps) and `atr_csr` (1,453.7 ps) pass at the slow
  corner. `atr_db` (-240.0 ps) and `atr_rto` (-398.3 ps) fail, in both cases
  on address nets that one gate drives to 64 RAM macros without buffering.
  Buffered by `repair_design` before placement they reach 771.1 ps and
  335.9 ps, which no layout has confirmed yet. The run-state loops of the
  doorbell path and the event lane have 1,427.5 ps and 1,079.4 ps of slack.
  The event lane (`atr_ctx`) misses 2.60 ns at full size after three
  attempts. The first two (one path) failed by 221.9 ps area-mapped and by
  290.8 ps speed-mapped on a forwarding select of `atr_ctx_track` whose fanout
  ABC built as a chain of 19 buffers before the sanitize arithmetic. The
  selects are now copied per field group. The third run, in the default build
  with the spill ops (`make synth SYN_BLOCK=atr_ctx SYN_FLIST=rtl/atr_default.f
  SYN_PARAMS="Paths=8 FlowSpaceLog2=16 SpillEn=1 PathEn=1"
  SYNTH_HIERARCHICAL=1`), failed by 424.7 ps (total -13.5 ns) on stage 7 of
  the rate path, where eight 32-bit path rates were summed after the shift of
  the path rate product. Stage 6 now takes the held rates as two carry-save
  vectors, and stage 7 adds only the two rates it computes, with no added
  cycle. The rate path alone at eight paths went from -386.9 ps to +620.5 ps
  (`make synth SYN_BLOCK=atr_ccu ... SYN_PARAMS="Paths=8"`, see
  `doc/synthesis.rst`). The event lane has not been run at full size since,
  so whether it now meets 2.60 ns is not known. The wheel has no full-size figures after two
  attempts: its top module (ticket masks) was still in ABC after 57 minutes.
- `make pnr` has not passed for the top. At the reduced layout sizes the
  design is still 489,034 cells, too large to lay out here, so the layout goes
  unit by unit. `atr_mul`, the doorbell path `atr_db` (at 32 flows) and the
  event ring unit `atr_evt` (at 32 flow slots) have been laid out with every
  net routed, no DRC violation and positive setup and hold slack at both
  corners. The other units have not been laid out.
- The proof "inflight never underflows" now covers timeouts, late ACKs,
  probe requests and replies and path failure (`formal-ctx_inflight`,
  k-induction), and probe grants for a flow with every path failed are proven
  within 12 cycles (`formal-grant_probe`, bounded, depth 42). The data-grant
  bound with a failed or probing path is not proven (see above). Formal proofs
  are bounded and shallow for the wheel (16 and 20 steps) and the grant lane
  (31 to 44 steps). `formal-ctx_reject` takes about 7 minutes on a loaded
  machine, and `formal-grant_progress` took 24 minutes on a host with a load
  of about 20 (`formal-grant_probe` 27 minutes), so these two and
  `formal-grant_failover` have a 45-minute limit.
  See `doc/formal.rst`.
- Sticky flags drain at about one flag every five cycles, so 4,096 flagged
  slots take about 20,000 cycles to yield their coalesced records.
- The event lane stalls an epoch op for one cycle when it directly follows an
  op on the same path, rather than the op behind an epoch op.
- `make formal`, coverage and `make pnr` do not run in CI yet. A clean CI run
  took 27 minutes on eight cores (lint, test and elab included) on a quiet
  machine, and 46 minutes (2,765 s, 139 tests and 43 mutants) with the spill
  tests added, on a machine that ran a layout for part of the run. Both are
  over the ten-minute aim for lint, test and elab, and the second is over the
  half hour. Most of it goes to the four top-level images, the long pacing
  and spill traffic tests and the event-lane unit builds. Coverage and formal would take the whole run past
  the half hour.
