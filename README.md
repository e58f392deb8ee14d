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
                     v                              |
 s_fb ---> atr_ctx (event lane) -- commands --> atr_db (doorbell path) <--- s_db
           ingress, sanitize, issue,                 |  DOORBELL_COUNT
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

## Builds

| Build | File list | Flows | Paths | Optional units |
|---|---|---|---|---|
| minimal | `rtl/atr_min.f` | 4,096 | 1 | none |
| default | `rtl/atr_default.f` | 4,096 on chip, 65,536 IDs | 8 | path unit, telemetry; spill not built yet |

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
design. The table holds 37 faults, 19 of them in control logic: 30 from the
core units, four from the event ring, host master and telemetry, two from the
flow timers and one from the path choice. Rows M004 and M007 drew a fault that
left the line unchanged, M016 drew an assertion line, and M039 and M042 drew a
stuck-at fault equal to the constant already assigned, so these five are kept
as no fault and are not run. The draw now skips such stuck-at faults. M033 is
waived, with its reason in the row. A later unit adds its rows with `scripts/mutants.py
draw`, which takes a `--unit` and `--glob` pair for each unit and draws over all
of them with one shuf.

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
| lint, test, elab | not yet timed (12 before these changes) | `.ci/run` |
| mutants | not yet timed (21 to 23 before these changes) | `.ci/run` |

## Measured results

Figures come from the minimal build in simulation (Verilator, fixed seeds) unless
the target says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| feedback accepted, 4,096 random flows | at least 95% of cycles | 100.00% | `top_throughput` |
| grants issued, same run | at least 95% of cycles | 99.59% | `top_throughput` |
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
| worst setup slack at the slow corner, synthesis at Flows 32, Paths 1, 8 slots | 0 or more at 2.60 ns | +572 ps (489,034 cells) | `make pnr` (synthesis step) |
| worst setup slack at the slow corner, rate path alone | 0 or more at 2.60 ns | +634 ps | `make synth SYN_BLOCK=atr_ccu` |
| worst setup slack at the slow corner, run-state block at 4,096 flows | 0 or more at 2.60 ns | +850.5 ps (167,394 cells) | `make synth SYN_BLOCK=atr_sched_state` |

## Known issues

Each line gives the issue and its reason. Failing tests listed in
`dv/known_failures.txt` run in `make test` and are reported there as known
failures.

- With ACKs lost or replaced by bad events, a path whose remaining ACKs after
  a window cut are all lost stays blocked with a window's worth of bytes in
  flight, because the minimal build has no retransmit timer to set C to G. The
  other flows then take its share. `top_badfb` checks for such a stall and its
  seed has none, but a run of the same test with seed 1 stalls one flow of
  eight in the replaced form and ends 12.8% above the clean run. That test's
  `rto_ns` (1 ms) is also longer than its 200,000-cycle runs.
- The default build is not complete. `atr_spill`, `atr_path` and the
  retransmit and probe timers of `atr_rto` have not been written, so
  `rtl/atr_default.f` holds the core, the event ring and telemetry only. Lint
  and elaboration run it with 8 paths and a 16-bit flow space, where flow IDs
  alias onto slots by their low bits.
- The event lane has no notification port and no telemetry tap yet. `atr_top`
  holds `ctx_note_valid`, `ctx_note`, `ctx_tap_valid` and `ctx_tap` at zero, so
  at the top level the ring writes no record and the histograms stay empty.
  The ring, the host master and telemetry are tested on their own
  (`evt_small`, `evt_full`, `tel`).
- The read side of the host master (spill fetches) has no source and no test.
- The host tests `host_order`, `host_stall`, `host_error`, `host_coal_count`,
  `host_coal_timer`, `host_coal_min`, `host_reset` and `host_paths` fail at the
  top for want of records (no notification port, telemetry tap or timers), so
  the host memory model, ring consumer and ring model have not yet seen a
  record from the engine. `host_stall` also measures grants on 73.53% of
  cycles with 512 flows (target 95%).
- `m_axi_bready_o` and `m_axi_rready_o` are high while `rst_ni` is low, where
  every ready output must be held low (`host_reset`).
- A trace record dropped by telemetry and one dropped by a full ring queue in
  the same cycle count once in `COUNTER[39]`.
- Sticky flags drain at about one flag every five cycles, so 4,096 flagged
  slots take about 20,000 cycles to yield their coalesced records.
- Path choice takes the lowest open path. Smooth weighted round robin and the
  path health states come with `atr_path`.
- The full-size top is not synthesized as one block, because a run of it ran
  out of memory, so full-size synthesis goes unit by unit (`make synth
  SYN_BLOCK=<unit>`, see `doc/synthesis.rst`). The wheel's fine-slot tails are
  now RAMs, and the full-size wheel passes the memory check with 528 macros.
  Of the full-size runs only
  the run-state block (`atr_sched_state`) has finished. Its 4,096:1 run-state
  select takes 695 ps and passes, but the scheduler, wheel, doorbell path,
  register block and event lane have no full-size timing yet, so the
  cross-unit paths through `rs_state_o` and `atn_valid_i` are not fully timed.
- `make pnr` has not passed. At the reduced layout sizes the design is still
  489,034 cells, too large to lay out here, so the layout has to go unit by
  unit. Only `atr_mul` has been laid out (no violations, positive slack at both
  corners).
- The event lane stalls an epoch op for one cycle when it directly follows an
  op on the same path, rather than the op behind an epoch op.
- Formal proofs are bounded and shallow for the wheel (16 and 20 steps) and
  the grant lane (31 steps for ownership, progress only in a narrowed
  environment). See `doc/formal.rst`.
- `make formal`, coverage and `make pnr` do not run in CI yet. Before the
  shared builds, the compile cache and the -O0 coroutine build, a clean CI run
  took 21 to 23 minutes on eight cores, 12 of them for lint, test and elab
  against the ten-minute aim. The run since then has not been timed, because
  the machine was short of memory and stalled every job.
- The spill rules for evicted flows with work, the on-chip flow state table
  and the timer expiry from the time of the grant that found a path empty are
  in the specification but not built.
