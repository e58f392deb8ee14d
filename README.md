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
           atr_ccu (rate path)          +---- atr_sched (grant lane) -----> m_gnt
          [atr_path: health, scores]    |  DRR, PACE, gating, virtual time,
               ^   |  PARAM_FLOW        |  [atr_path: path choice, probes],
     timer ops |   |  PARAM_PATH -----> |  run state, attention bitmap
               |   |  <----- GRANTED -- |
           atr_rto |  --- attention --> |       pop ^       | insert
  (flow timers) <--|------------ arm -- |       atr_wheel (calendar)
                   |                    +-----------------------------------+
                   +-- notifications, tap --> atr_evt (event ring) --> atr_hmem --> m_axi
                                              atr_tel (telemetry)     (AXI4 master)
                                                                          ^
   atr_spill: ID states, fetch entries, parked events, write-backs -------+ records
   atr_spill_merge: evicts and installs between atr_spill and the three lanes
   [atr_path] (path unit): health, quarantine, probe requests and new entropy in modify A
   and scores at publish of the event lane, path choice and probe picks in the grant lane's
   decision, the two halves joined by PARAM_FLOW, PARAM_PATH and the attention bitmap
```

## Features

- Feedback descriptors carry a cumulative per-path byte position, so a lost
  or rejected ACK is repaired by the next accepted one, and a path stays open
  for one packet beyond its window, so the bytes of a lost ACK do not close
  it meanwhile.
- Sanitizing by flow range, kind, path, future and stale timestamps, live
  flow, generation, sequence window and duplicates, bytes past the granted
  count and a per-flow event-rate bucket. Each reject is counted by cause and
  changes no other state.
- A read-modify-write pipeline over four banks of single-port SRAM with
  forwarding by flow and by path, so one flow takes an event every clock.
- Retransmit timers per flow (`atr_rto`), checked as ops of the event lane in
  order with the flow's events, within 8,192 cycles of a deadline at light
  timer load and within a stated bound at any load, with timer ops taking one
  slot in two while they fall behind. A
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
- One AXI4 master (256-bit data, 4-bit ID) that sends write data once the
  burst's address is presented, never waiting for AWREADY, shared by its
  write sources a
  whole burst at a time in round robin, with responses routed back by ID.
- Telemetry (default build): per-path RTT and ECN histograms of a selected
  flow set and sampled trace records through the ring.
- Spill (default build): 65,536 flow IDs backed by 512-byte records in host
  memory, 4,096 of them on chip in direct-mapped slots. A miss parks the
  flow's events (256 entries) and holds its doorbells in one of 16 fetch
  entries, the occupant of the slot is evicted and written back, and the
  fetched record is installed before the parked events replay in order. An
  evicted flow with work is recorded in a bitmap and fetched back by a
  scanner, which gives a just-installed flow a residency and lets the flows
  of one slot take turns. Host errors are retried, and a flow lost to them is failed and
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

CI also runs `make formal` (SymbiYosys proofs, see `doc/formal.rst`). Other
targets: `make sva-faults` (deliberate faults that the bound formal checkers
must catch in simulation), `make model` (Murphi models of
the lane pipelines and the spill protocol, Debian package rumur), `make coverage`
(see "Coverage" below), `make synth` and `make pnr` (the
OpenROAD flow on ASAP7, with `FLOW_HOME` set), and `make gls-min` and
`make gls-default`, which synthesize the top at reduced sizes and run its
netlist in one host test and from an unknown start (see the synthesis notes,
"Netlist simulation"). A single test runs by its name,
for example `make top_pacing_800g`, and a single mutant by its row, for example
`make mutant-M012`.

`make mutants` applies each fault of `dv/mutants/table.tsv` to a copy of the
tree and runs the test named in its row, once that test has passed on the
unchanged tree. The faults are deliberate test bugs and never a switch in the
design. The table holds 47 faults, 24 of them in control logic: 30 from the
core units, six from the event ring, host master and telemetry, two from the
flow timers, one from the scheduler's use of the chosen path, four from the
spill unit and four from the path unit (M053 to M056, two in control). M051 and
M052 in the host master are killed by `evt_small`. Rows M004
and M007 drew a fault that left the line unchanged, M016 drew an assertion
line, M039 and M042 drew a stuck-at fault equal to the constant already
assigned, and M047 drew a fault that does not compile, so these six are kept
as no fault and are not run. The draw now skips such stuck-at faults. M033 is
waived, with its reason in the row. M053 (the path-choice row written at every
retire) survived `sched_path8_paths` and is waived as reasoned equivalent, with
the reasoning in its row and no eqy proof, so two rows are waived. M054 first
named `sched_path8_paths`, which sends no probe grant, and survived it. Its row
names `sched_path8_probe`, which kills it. M030 (the grant lane's own
attention set inverted) named `sched_gating` and survived it once a wake
before the flow's due no longer grants, because the spurious wakes it makes
then only reinsert their flows. Its row names `sched_mix`, which kills it
(flows left idle in the pipeline state). A later unit adds its rows with `scripts/mutants.py
draw`, which takes a `--unit` and `--glob` pair for each unit and draws over all
of them with one shuf. A row whose line has moved within its file is found by its
text. When a file is split, a row whose line leaves it moves to the same line in
the new file, with its text as renamed there: M019 and M022 moved this way from
`atr_ctx.sv` to `atr_ctx_read.sv`, M014 from `atr_ccu.sv` to `atr_ccu_gap.sv`, and
M049 from `atr_spill.sv` to `atr_spill_ev.sv`.
When the path unit was taken out of the event lane and the scheduler, the rows
whose lines moved within their files (M012, M013, M016, M021, M031, M032, M036
and M045) were set to the new line of the same text.

CI (`.ci/run`) runs `make -j test mutants` on every core, and lint and
elaboration beside it in a make of their own. In one make they would start
only once every test had been started, because make walks its goals in order
and waits at each job for a free slot. That is why they used to finish after
19 to 24 minutes, although `make lint` takes 10 s and the elaboration of the
minimal and default builds 97 s and 136 s (`make elab-min`, `make
elab-default`, on a loaded machine).

Tests that differ only in plusargs share one build (the top-level suites, the
scheduler with the wheel and with the model wheel at 256 flows, each wheel
size, the spill unit and the host master), and tests start
in the order of their time limits, longest first. Verilator writes the C++ and
`scripts/verilate.sh` compiles it in a make that joins the caller's job server,
so a long build spreads over idle slots, where Verilator's own build runs one
job at a time. The Verilator runtime objects are compiled once for each set of
flags into `build/runtime` (`scripts/runtime_cache.sh`), and with ccache on the
path every other compile goes through it.

Verilator inlines every task call of a testbench's initial block, so the block
fills a few functions of 5,000 to 113,000 lines each, coroutines or plain
functions. gcc takes 134 s to build one of 25,000 lines at -O1 and 14 s at -O0,
and the block does little work per clock. After Verilator has run,
`scripts/arrange_model.py` moves every such function of over 5,000 lines into
a file of its own (`*__InitialN.cpp`), which `scripts/sim.mk` builds at -O0,
as it does the code that runs once (Verilator's slow files). The rest of the
file the function came from stays at -O1. That file holds the assertion
sampling (`_eval_sample`), which runs every clock, and it used to be built at
-O0 with the initial block. The script also lists the files of the model
largest first, so that the longest compiles of an image start first. Output
files are split at 10,000 statements.

Every test of the engine runs on one testbench, `dv/top/tb_atr_top.sv`, built
once per build as the image `top_min` or `top_default`, so there are two
top-level images. The testbench holds three test areas (top, host and spill)
with one shared set of models, power-up and reset, and a test picks its area
with `+AREA=`. Every area drives the engine with the same stream drivers,
AXI4-Lite master, grant sink and host memory model (`atr_host_memory`), and
uses the same profile, command and init helpers. Only the spill area keeps a
`push_command` and `collect` of its own, which judge completions with the spill
model. In a spill test the feedback and doorbell queues are `fb.queue` and
`db.queue`. The Makefile sets it from the first word of the test's name, or
from `T_AREA` for a name that starts otherwise. A new test is a task in its
area's file (`dv/top/tb_atr_top.sv`, `dv/host/tb_atr_host.svh`,
`dv/spill/tb_atr_spill.svh` or an include file of the area), a line in that
area's dispatch on `+TEST=`, and an entry in the area's `test.mk` that names
the image of its build:

```
TESTS += spill_example
spill_example_IMAGE := top_default
spill_example_PLUSARGS := +TEST=example
spill_example_TIMEOUT := 900
```

A second top-level image reruns the suite with one line in its `test.mk`, for
example `$(call RERUN_TESTS,top_default,top,top8,$(TOP_TESTS))`, and the
reruns keep the area of the tests they copy. Each test
writes its build and run wall times to `build/<test>/time`, and CI prints when
each target finished and the slowest jobs.

Measured on this machine with other work running (load average 20 to 28 on
eight cores), so wall times are long and CPU times are the better comparison.

| Job | Before | After | Measured with |
|---|---|---|---|
| lint, both builds and the common blocks | reported 19 to 24 minutes into a CI run | 10 s on its own | `make lint` |
| elaboration, minimal and default | reported 25 to 36 minutes into a CI run | 97 s and 136 s on their own | `make elab-min`, `make elab-default` |
| `ctx_spill`, build | 3,016 s and 1,668 s wall, one job | 440 s wall, sharing three jobs with `ctx_paths8` (967 s of CPU for the two) | `make ctx_spill ctx_paths8` |
| `ctx_paths1`, build and run | 516 s wall, 155 s CPU | 160 s wall at two jobs, 139 s CPU | `make ctx_paths1` |
| one 25,000-line function of the `ctx_spill` initial block | 134 s at -O1 | 14 s at -O0 | gcc alone |
| `top_pacing_1g`, 300 and 1,300 of its grants | 17 s and 72 s (11,000 cycles/s) | not run | the `top_min` image |
| `top_pacing_10g`, run | quantum 1,024, 3.1 million cycles, not timed | quantum 256, 0.79 million cycles, 48 s | the `top_min` image with its plusargs |
| `top_pacing_400g`, run | quantum 65,536, 5.0 million cycles, not timed | quantum 16,384, 1.26 million cycles, 73 s | the `top_min` image with its plusargs |
| `spill_traffic` with `+ROUNDS=4000` (3.1 million cycles of the full run's 3.17 million), run | 428.6 s CPU | 291.3 s CPU, the same log | the `spill_default` image (the spill tests' own, before the shared testbench), sampling at -O0 and at -O1 |
| `wheel_random`, its first 1.5 million cycles (`+watchdog=1500000`) | 50.2 s CPU | 14.9 s CPU, the same log | the `wheel_4k` image, sampling at -O0 and at -O1 |
| `top_pacing_1g`, run (7.9 million cycles) | 662 s wall in the last clean CI run (about 12,000 cycles/s) | 368 s wall, 301 s CPU (26,000 cycles/s, load about 11) | `make top_pacing_1g` |
| mutant M038 (`tel`), build | 35 s wall for the baseline build | 9 s wall, 12 of 13 compiles from ccache | `make tel mutant-M038` |
| mutant M029 (`sched_mix`), build of `sched_min` | 8 s wall for the cached baseline | 64 s wall, 28 of 56 compiles from ccache | `make sched_mix mutant-M029` |

A mutant changes the numbering of Verilator's temporaries in the model's root
header, which every file of the model includes through the precompiled header,
so only the files that do not include it come from ccache.

The old `ctx_paths1` figure was taken in a clean copy of the tree side by side
with a build split at 2,000 statements, which took 189 s of CPU, and the
figure at 10,000 statements shortly after. Both new builds found the runtime
objects already in `build/runtime`.

## Measured results

Figures come from the minimal build in simulation (Verilator, fixed seeds) unless
the target says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| feedback accepted, 4,096 random flows | at least 95% of cycles | 100.00% | `top_throughput` |
| grants issued, same run | at least 95% of cycles | 99.36% | `top_throughput` |
| feedback accepted, 4,096 random flows on 8 paths, timers armed (default build) | at least 95% of cycles | 99.98% | `top_paths_throughput` |
| grants issued, same run | at least 95% of cycles | 98.88% | `top_paths_throughput` |
| lone-flow rate error and spacing, default build, 100 and 800 Gb/s | within 0.1%, within 8 cycles | at most 0.00089%, at most 5.83 cycles | `top_pacing_100g_default`, `top_pacing_800g_default` |
| timer ops' share of event-lane slots, 4,096 flows, 8 paths, all armed | fits the 5% slack | 1.06% | `rto_paths8` |
| timer check and timeout after the deadline, 4,096 flows due together, 8 paths all timed out, full feedback load (unit) | within `TimerBound`, 78,336 cycles | check 74,109, timeout 74,142 cycles; feedback kept 52.3% of slots meanwhile | `rto_paths8` |
| the same, 1,024 flows, 1 path | within `TimerBound`, 5,632 cycles | check 4,486, timeout 4,506 cycles | `rto_paths1` |
| timer check and timeout after the deadline, 4,096 flows due together, 8 paths, a create waiting from every 150 cycles (unit) | within 82,172 cycles (`TimerBound` plus 7 cycles per create) | check 77,624, timeout 77,665 cycles; feedback kept 49.4% of slots meanwhile | `rto_paths8` |
| the same, 1,024 flows, 1 path | within `TimerBound`, 5,632 cycles | check 4,485, timeout 4,505 cycles | `rto_paths1` |
| failed path (use case 4): timeouts to quarantine, data on the path while down, probe to active (default build) | failed at the third timeout, none, returns on a successful probe | third timeout, 0 data grants, 1,154 cycles after the answered probe | `top_paths_fail` |
| all eight paths failed (default build) | probe grants only, no hang, data resumes on the healed path | 47 probe grants and 0 data grants in 47,104 cycles; healed path active 7,309 cycles after healing | `top_paths_all_fail` |
| timeout after its deadline, 4,096 flows due together under a probe reply every cycle (default build) | within `TimerBound`, 78,336 cycles | at most 8,499 cycles, all 4,096 checks in time | `top_timer_load` |
| first probe after a path fails, `rto_ns` 50 us, `probe_ns` 10 us and 80 us (default build) | one probe interval plus `TimerSlack` | 10.7 us and 85.3 us | `top_first_probe_short`, `top_first_probe_long` |
| quiet path granted at 1,995 us, RTO 1 ms, checked near 2,000 us | no timeout, ACK at 2,010 us accepted | 0 timeouts of path 3, ACK accepted | `top_quiet_path` |
| grant spacing of a 100 Gb/s flow beside two flows hit by a doorbell and a publish in every cycle | within 32 cycles of budget x gap (proposed data-grant bound) | at most 11.17 cycles over (137 for 125.83), default build 12.17 | `top_attn_latency`, `top_attn_latency_default` |
| lone-flow long-run rate error, 1 to 800 Gb/s, 10,000 grants each | within 0.1% | at most 0.0021% (10 Gb/s, quantum 256) | `top_pacing_*` |
| lone-flow grant spacing against budget x gap | within 8 cycles | at most 7.5 cycles | `top_pacing_*` |
| event to the insertion that uses it, 64-to-1 incast | at most 24 cycles | 0 misses at 24 cycles | `top_incast` |
| feedback handshake to PARAM write | at most 20 cycles | 20 cycles | `ctx_paths8` |
| same-flow grant round trip | at most 12 cycles | 9 to 10 cycles | `sched_rate` |
| longest hold of class choice, two flows with a publish in every retire cycle | at most 12 cycles | 4 cycles | `sched_storm` |
| grant spacing of 100 Gb/s flows beside that storm | within 32 cycles of budget x gap | at most 9 cycles over | `sched_storm` |
| probe request written in S2 to S5 of a decision, to its probe grant | no figure (attention latency and one round trip) | 19 to 21 cycles after that decision's retire | `sched_path8_late` |
| probe request of a flow in the wheel among back-to-back modifies of scheduled flows, to its probe grant | within 96 cycles ("Attention server") | at most 35 cycles over 8 requests | `sched_path8_churn` |
| install or create on a scheduled slot whose reschedule the wheel refuses, to its first grant, no other flow due | within 331 + 19 = 350 cycles of the last refusal once the wheel has room ("Refused reschedules"); the test checks 320 | 276 cycles for both | `sched_model_refused` |
| kept create and 16 gap falls kept behind it, every reschedule refused, retry spacing | each retry within 331 + 87 + 20 = 438 cycles of the refusal before ("Refused reschedules") | retries 267 cycles apart | `sched_model_refused_stream` |
| same, retry of every kept slot | within 17 retries and 17 x 438 = 7,446 cycles of its keep, no fresh reschedule handed to the wheel while one is kept and the wheel refuses | at most 5 other retries first, longest wait 1,525 cycles, no fresh handover | `sched_model_refused_stream` |
| same, once the wheel takes reschedules, all kept taken and the create's first grant | all taken within 331 + 16 x 75 = 1,531 cycles of the last refusal, grant within 1,558 | all taken after 508 cycles, first grant after 456 | `sched_model_refused_stream` |
| kept create retried while the wheel pops every clock (2,964 pops in 3,000 cycles) | each refusal within 331 cycles of the one before, retry taken within 331 cycles of the last refusal | longest 329 cycles, taken after 328 | `sched_model_refused_busy` |
| probe request of a flow in the wheel whose touch is kept, no flow due, to its probe grant | within 19 cycles of the wheel's take of the retry | 11 cycles | `sched_model_refused_busy` |
| kept create retried while every other slot from the server's pointer round to it wants a touch (156 touches) | each retry within 331 + 87 + 20 = 438 cycles of the refusal before ("Refused reschedules") | 269 cycles | `sched_model_refused_scan` |
| one refused gap fall, then one every 100 cycles over 32 flows in the wheel, pop every clock, wheel taking every later reschedule | kept set empty within 438 + 5 x 95 = 913 cycles of the refusal, no slot kept after the first take | empty after 540 cycles, none kept after | `sched_model_refused_load` |
| queued insertion meeting a PARAM_FLOW write of its slot after its decision's read, 240 trials with the second of two gap writes 1 to 24 cycles after the first and insertions held back on 30% of cycles | every insertion with a computed due uses the gap of the last write at T - 4 or earlier, or a later one ("Latency") | 555 insertions checked, 26 of them waited past such a write, 0 failed | `sched_model_insert_rule` |
| 40 kept slots draining with the wheel taking every retry, an idle flow rung at the first take, to its grant | within 3 + 95 + 87 + 6 = 191 cycles of the doorbell ("Attention server"), drain within 39 x 95 + 87 = 3,792 cycles of the first take | grant 18 cycles after the doorbell, drain 586 cycles | `sched_model_refused_drain` |
| RTL rate and gap against the floating-point model | at most 0.2% | at most 0.023% | `ccu_rate` |
| steady window, 1% RTT inflated and 20% bad events added, against clean | within 10% | 0.7% above | `top_badfb` |
| steady window, 20% of ACKs dropped, against clean | within 10% | 3.4% above | `top_badfb` |
| steady window, 1% RTT inflated and 20% of events replaced by bad ones, against clean | within 10% | 4.6% above | `top_badfb` |
| steady window, 1% RTT inflated and 20% of ACKs replaced by a malformed beat, an old sequence number or the previous ACK, against clean | within 10% | 4.3% above | `top_badfb` |
| the same at small windows, two groups of 16 flows each on a 400 Gb/s bottleneck of its own, group 1 against the clean group over cycles 80,000 to 120,000 | within 10% | 1.1% above (2.631 against 2.602 packets), 3 flows stalled; default build 5.9% above (2.714 against 2.564), 2 stalled | `top_badfb`, `top_badfb_default` |
| the same with `rto_ns` 10 us, group 1 against the clean group, each the mean of four runs from reset | within 10% | 2.2% below (2.531 against 2.587 packets, runs 3.7% below to 0.3% above), 1.2% of group-1 samples stalled; default build 2.1% below | `top_badfb_timer`, `top_badfb_timer_default` |
| control of that measurement, both groups clean, group 1 against group 0 over four runs | within 10% | 0.4% below (2.578 against 2.588 packets); default build 0.1% below | `top_badfb_timer`, `top_badfb_timer_default` |
| event ring held full for 100,000 cycles (unit test, 64 flow slots) | no record lost or duplicated | none: 43,123 notifications, 2,020 delivered alone, 29,134 in 24 coalesced records, 11,969 trace records dropped and counted | `evt_small` |
| event ring not consumed for 100,000 cycles under feedback, 512 flows (default build) | no event lost or duplicated | none: `COUNTER[16]` equals the model's 124,996 accepted events, 623 trace records read once and 1,876 dropped and counted for 2,499 samples due, 64 records through the overflow queue; feedback accepted on 100.00% and grants on 97.87% of the 100,000 cycles | `host_stall` |
| 65,536 flows spilled under traffic with churn and a profile switch (use case 5, default build) | no event lost or duplicated | none: 109,738 events and 99,687 grants match the model, hit rate 91.15%, no flow left with work after the drain | `spill_traffic` |
| evicted flow with backlog and nothing in flight fetched back (review R2-1) | within 600,135 cycles, checked against 149,248 | read done 7,941 cycles after its write-back (the evicting flow's residency), next grant after 8,003 | `spill_fetch_back` |
| 1,024 recorded flows fetched back, reads of 448 cycles (default build) | within 600,135 cycles, checked against 149,248 | 114,161 cycles at most, 57,085 mean | `spill_fetch_back_many` |
| two, then eight backlogged flows of one slot swapped by the scanner (default build) | no swap within 4,096 cycles of a read, grant share of every flow at least 16.13% with two flows and 3.10% with eight over the run, checked against 18.82% and 4.03% | 7,790 and 7,772 cycles at least, smallest share 49.21% and 12.16% | `spill_residency` |
| two, three and eight backlogged flows of one slot at the spill unit | time on chip of every flow at least 16.75%, 9.93% and 2.79% of the run, checked against 18.15%, 12.10% and 4.03%, installs in cyclic ID order | 48.77%, 32.49% and 12.18%, in order | `spill_cases` |
| miss to install at the spill unit, 2% host errors (misses with an error left out) | within 348,418 cycles, checked against 56,864 | 1,847 cycles (seed 3) | `spill_random` |
| modify of a flow among misses, command at the spill unit to its completion (1 to 40 cycles after the answer) | within 212,394 cycles, checked against 34,656 | 1,234 cycles over 1,072 modifies (seed 3) | `spill_random` |
| modifies of a miss's slot offered back to back at the spill unit, completed while the miss waits | at most 1 ("Misses and parking") | 1 of 200 | `spill_cases` |
| the same with an event and a doorbell of two other flows waiting on the slot | at most 1 each, held modify within 348,930 cycles, installs within 348,418 and 416,686 cycles, checked against 57,376, 56,864 and 68,224 | 1 and 1 of 200, held modify 256 cycles, installs 102 and 163 cycles | `spill_cases` |
| last doorbell of the occupant offered at every offset from 6 cycles before to 40 after a miss's beat on its slot (94 rounds) | count kept in the evicted record or in the flow after its fetch-back | 0 lost, 2 found on chip at the evict job's residency read, 4 held across the evict | `spill_cases` |
| doorbell 0 to 3 cycles ahead of an evict in the doorbell path, behind commands of another flow | applied before the evict reads the entries | all four applied, and every evict of the random phase after the doorbells ahead of it (234 and 82 evicts) | `db_alias`, `db_direct` |
| evict in the doorbell path and the grant lane behind every command the event lane passed before it, place sent 0 to 24 cycles after the evict | every evict at its place, a modify of the evicted flow held at the input leaves first | 234 and 82 evicts at their places, the modify first, 1,541 and 422 doorbells taken after an evict applied ahead of it | `db_alias`, `db_direct` |
| install of a slot while the lanes hold its evicted record 1,500 cycles (a stalled grant port) | not before the record is back ("Fetch, evict and install") | install 1,540 cycles after the evict, 405 installs checked against records in the lanes | `spill_cases` |
| create into the slot of an evict whose beats the grant lane has not matched | its PARAM writes after the grant lane has taken the evict ("Commands with spill") | first micro-op 2 cycles after the evict's first beat | `ctx_spill` |
| worst setup slack at the slow corner, synthesis at Flows 32, Paths 1, 8 slots | 0 or more at 2.60 ns | +572 ps (489,034 cells) | `make pnr` (synthesis step) |
| worst setup slack at the slow corner, rate path alone | 0 or more at 2.60 ns | +634 ps | `make synth SYN_BLOCK=atr_ccu` |
| worst setup slack at the slow corner, rate path alone at eight paths | 0 or more at 2.60 ns | +620.5 ps (67,979 cells); flow rate sum into `rate_sum_q` +712.4 ps | `make synth SYN_BLOCK=atr_ccu SYN_FLIST=rtl/atr_common.f SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ccu_match.sv rtl/event/atr_ccu_gap.sv rtl/event/atr_ccu_delay.sv rtl/event/atr_ccu.sv" SYN_PARAMS="Paths=8" SYN_CORES=2` |
| worst setup slack at the slow corner, event lane at full size, default build with the spill ops | 0 or more at 2.60 ns | +172.0 ps, +199.8 ps buffered (428,748 cells, 68,163 flops, 160 macros) | `make synth SYN_BLOCK=atr_ctx SYN_FLIST=rtl/atr_default.f SYN_PARAMS="Paths=8 FlowSpaceLog2=16 SpillEn=1 PathEn=1" SYNTH_HIERARCHICAL=1` |
| worst setup slack at the slow corner, spill merge, spill command check and spill scanner alone (default build) | 0 or more at 2.60 ns | +1,336.5 ps, +1,335.4 ps, +1,155.5 ps (4,839, 2,947 and 59,827 cells), the merge and the scanner unchanged by buffering | `make synth SYN_BLOCK=atr_spill_merge SYN_FLIST=rtl/atr_default.f SYN_PARAMS="Paths=8" SYNTH_HIERARCHICAL=1`, likewise `atr_spill_cmd` (`FlowSpaceLog2=16 Paths=8`) and `atr_spill_scan` |
| worst setup slack at the slow corner, run-state block at 4,096 flows | 0 or more at 2.60 ns | +850.5 ps (167,394 cells) | `make synth SYN_BLOCK=atr_sched_state` |
| worst setup slack at the slow corner, grant lane at full size, default build with the retry ahead of the attention scan | 0 or more at 2.60 ns | +139.0 ps (337,119 cells, 32,039 flops, 112 macros) | `make synth SYN_BLOCK=atr_sched SYN_FLIST=rtl/atr_default.f SYN_PARAMS="Paths=8 PathEn=1" SYNTH_HIERARCHICAL=1` |
| worst setup slack at the slow corner, calendar wheel at 4,096 flows, hierarchy kept | 0 or more at 2.60 ns | -2,735.1 ps, missed (102,523 cells, 6,713 flops, 624 macros) | `make synth SYN_BLOCK=atr_wheel SYN_FLIST=rtl/atr_min.f SYNTH_HIERARCHICAL=1` |
| layout of the RTT filter: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +54.4 / +865.1 ps, hold +87.8 / +53.4 ps (WC / BC), 3,915 cells | `make pnr SYN_BLOCK=atr_rtt` (see `doc/synthesis.rst`) |
| layout of the sanitize unit, one path: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +181.1 / +930.5 ps, hold +88.5 / +53.8 ps (WC / BC), 2,966 cells | `make pnr SYN_BLOCK=atr_sanitize CORE_UTILIZATION=20` (see `doc/synthesis.rst`) |
| layout of the doorbell path at 32 flows: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +960.1 / +1,529.4 ps, hold +47.5 / +21.5 ps (WC / BC), 15,188 cells | `make pnr SYN_BLOCK=atr_db` (see `doc/synthesis.rst`) |
| layout of the event ring unit at 32 flow slots: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +962.1 / +1,286.7 ps, hold +55.5 / +7.6 ps (WC / BC), 24,724 cells, 4 macros | `make pnr SYN_BLOCK=atr_evt` (see `doc/synthesis.rst`) |
| layout of the telemetry unit: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +762.1 / +1,281.7 ps, hold +30.2 / +10.0 ps (WC / BC), 7,591 cells, 4 macros | `make pnr SYN_BLOCK=atr_tel` (see `doc/synthesis.rst`) |
| layout of the timer unit at 32 flows, one path: unrouted nets, DRC, setup and hold slack at both corners | 0, 0, 0 or more | 0, 0; setup +379.8 / +1,336.5 ps, hold +24.4 / +16.2 ps (WC / BC), 18,370 cells | `make pnr SYN_BLOCK=atr_rto SYN_PARAMS="Flows=32" CORE_UTILIZATION=11` (see `doc/synthesis.rst`) |
| control outputs of the synthesized top (32 flows, one path, 8 + 8 slots) from an unknown start in Icarus | valids and readies low in reset, all 14 known for 500 cycles after it | all low and known, 7,196 checks; with `rst_ni` unknown 442 of 476 checks fail | `make gls-xstart-min` |
| host test `+TEST=idle` on the synthesized top (32 flows, one path, 8 + 8 slots, 549,851 cells) | passes against the model | 159 checks, 30,983 grants checked, 34,900 cycles | `make gls-test-min` |
| line and branch coverage of every unit, both builds, and cover points of the plan | 90% or more each, every point hit | lowest `evt` 96.8% of branches, all 74 points hit (326 tests) | `make test coverage` |

## Coverage

`make test coverage` builds every test instrumented for Verilator's line,
branch and cover-point coverage, takes the verdicts and the coverage from the
same runs, and reports each build by unit in `build/coverage_<build>.txt`. CI
runs the suite this way (`make test coverage mutants` in `.ci/run`), and a
missed target fails the run. The target is 90% of the lines and of the branches of every
unit and a hit of every cover point of the test plan. The flow, its cost, the
cover points, the exclusions (`dv/coverage_exclusions.tsv`) and the results
are in `doc/verification.rst` ("Coverage").

## Known issues

Each line gives the issue and its reason. Failing tests listed in
`dv/known_failures.txt` run in `make test` and are reported there as known
failures. Each entry names the check that is expected to fail, as a pattern
of the failure line in the test's log, and the test is a known failure only
when it ends with the status fail and every failed check matches that
pattern. A time-out, a crash or any other failed check fails the run. The
format is given at the top of the file.

- A profile commit that raises `mtu_log2` widens the open test of every flow
  on that profile at once but sets no attention, so a flow that was blocked
  stays blocked until the next event on one of its paths wakes it, as "Grant
  decision" states. No test commits a new `mtu_log2` under a blocked flow,
  and `WayBack_A` in the scheduler tests would fire on one.
- The reference model adds the window and the packet of the open test in 32
  bits, so it would close a path with a window of `2^32 - 2^mtu_log2` or more,
  which the RTL and the unit checks keep open. The event lane never publishes
  such a window (at most `(2^24 - 1) << 5` bytes), so no test reaches it.
- `spill_traffic` on the shared drivers (seed 1) passes with 994,087
  checks, 109,738 events, hit rate 91.15%, the worst miss 3,464 cycles to
  its read over 29,844 misses and feedback accepted on 10.16% of offered
  cycles over 3,444,281 cycles.
- The wheel judges a node live while it is the newest node of its flow slot,
  read from three live-node RAMs with three install registers forwarded (see
  the wheel notes). This replaced the tickets and ticket masks. The review of
  the changed specification found one fault in it, the timing of the transfer
  walk's live-node read (C-9 in the design review). Every grant-lane proof
  (which include the wheel) has been run on it (see below).
- The wheel proofs cover about five cycles of operation and never reach the
  transfer or the cascade, so the forwarding of the two walks' live-node
  reads is checked only in simulation (`wheel_*` tests).
- The top-level path-choice check cannot see which published values a grant
  was decided on. The model keeps every credit state that some recent view of
  the open set, scores and weights explains (32, 4,096 in `top_paths_fail`
  and `top_reset_timers_default`, 65,536 in `top_paths_all_fail`), so after
  timeouts of several paths within the publish lag a grant may take any of
  several paths and pass. Each test prints how many grants had only one possible path. A
  modify's new weights are offered to the check only from its completion on.
- Host tests at the top level: the ring model checks which accepted event
  each trace record samples, but for the events between two `TEL_SAMPLE`
  writes less than 64 cycles apart it accepts any of the three counts the
  specification leaves open, and it does not model a chain of such writes. In
  `host_paths` most path records are folded while the consumer is held off,
  so only one failed and one recovered record had their entropy compared with
  a grant. No write response is reordered in the host tests, because the ring
  is the only write source and uses one ID. `spill_wb_ring` reorders them
  across IDs.
- The coalescing tests drain for longer than `rto_ns` after the fabric stops,
  and the reference model has no timeouts. On the slower link
  (`+LINK=1000`, seed 1) `host_coal_count` reports nine grants on a closed
  path after the timeouts, such as 57,344 bytes outstanding against the
  model's window of 56,544 at cycle 544,794. They fall one flow per cycle,
  about 1 ms after the fabric stopped, where the timeouts are due, and a
  timeout opens the path, so the model departs there and not the engine
  (`COUNTER[28]` was not read to confirm the timeouts). That run was made
  before the open test took its packet above the window, under which that
  example is open, and the slower link has not been run since. On the
  default link no grant meets the check.
- Telemetry counts an event that the spill unit parked when it replays,
  behind later events of other flows, under the `TEL_SAMPLE` value of its
  beat, or under the value the current one took over from once a later
  write has become current ("Telemetry" in the specification). A count in
  beat order across a park would need the tap of every later event held
  until the parked one is decided. The beat number is 24 bits, so an event
  parked for 2^24 or more later beats may be counted under either value;
  this limit is reasoned, not run. `spill_sample` lets the parked events replay alone
  in the lane, so the top-level check sees their place in the count only
  there. Where a replay falls among other events is checked at the unit
  (`tel`) against a lane model, not against the RTL of the spill unit.
- In `spill_traffic` (use case 5, spill part) feedback is accepted on 10.2%
  of offered cycles, with 8.8% of events missing and about 1,490 cycles from
  a miss to its last read beat on average, which is what 16 fetch entries
  allow. Use case 5 gives no acceptance figure for spill. A miss once took
  141,355 cycles to its read, before the spill sequencer picked installs and
  evicts in rotation, when a fixed priority by fetch entry number held a high
  entry off behind low ones.
- `spill_traffic` passes on the merged design (seed 1): 833,686 checks,
  110,111 events and 100,072 grants against the model, hit rate 91.14%, the
  worst miss 3,436 cycles to its read over 29,828 misses (bound 53,264 then,
  56,864 since, against which a rerun after the held-generation and
  residency changes gave the same figures), and
  feedback accepted on 11.26% of offered cycles over 3,168,789 cycles with
  the drain. On the residency change alone, before the install order was
  merged, its drain did not end within 1,000,000 cycles: 10,125 flows were
  recorded when it started, and the scanner took about one per 106 cycles
  with misses competing. The specification bounds a fetch-back only with no
  miss competing, so the drain's limit still has no derived bound behind it.
  The smaller copy
  `spill_traffic_small` (16,384 IDs, 10,000 rounds) drains and passes,
  with the check that no flow is left on chip with backlog, an open window
  and nothing in flight. Run with the same testbench on the design before
  the spill install order, it left 2,172 such flows blocked with their
  attention bit clear. The grant lane's install then did not wait for the
  event lane's publish and could block the flow on the previous occupant's
  windows, which fits, but no single flow was traced there.
- An evict used to reach the doorbell path ahead of doorbells still in its
  input buffer, so a doorbell passed for an on-chip flow just before its
  evict could be rejected as not live and its count lost. The doorbell path
  now issues an evict only after every doorbell that reached it with the
  evict or before it. The case is tested at the unit only (`db_alias` and
  `db_direct`, a doorbell 0 to 3 cycles ahead of an evict behind commands of
  another flow, and the order of every evict of the random phase), which
  failed on the design before the change. No top-level test places a
  doorbell in that buffer when an evict arrives, because it needs commands
  issued there in the two cycles before the evict, which the top-level
  testbench cannot time. A doorbell of the occupant found on chip before the
  evict job's residency read and held by the drain is looked up again once
  the evict is taken and goes to a fetch entry. `spill_cases` builds it at
  the unit (two such doorbells over 94 offsets), and it passed on the design
  as it was, so the RTL was not changed for it.
  At the top, `spill_spec_db_evict` offers a doorbell of the evicted flow at
  every cycle from 4 before to 48 after the event that evicts it and checks
  that the flow is granted its last count once it is back. It passed with
  seed 1 on the design before the change (`make spill_spec_db_evict`, 55 s):
  none of 106 doorbells was lost and 18 were in the evicted record.
- A second held count leaves the spill unit before its fetch entry is freed,
  so an evict that a waiting beat of another ID starts finds it applied. At
  the top, `spill_spec_db_release` reaches this order only with the doorbell
  output free when the install ends, and the count leaves three cycles before
  the entry is freed. The case in which the output is full and the entry must
  wait for it is built at the unit only (`spill_cases`).
- A class deficit of the grant lane now saturates at -2^25 bytes instead of
  wrapping, because the grants of wakes are charged without class choice
  (see "Class choice" in the grant lane notes). The saturation adds a
  compare and a select at the end of the path from `cmd_q` into
  `u_drr.deficit_q`, which was the worst path after buffering in the grant
  lane's synthesis. Synthesis has not been run since, so its slack is not
  known.
- The default build accepts every 16-bit flow ID, so neither an event
  (cause 0) nor a doorbell (`COUNTER[19]`) can be rejected for flow range
  there. `top_spec_reject_default` and `top_spec_doorbell_default` send an
  absent ID in a live flow's slot instead. `top_spec_reject` has no case for
  cause 11 (spill failed), which needs a record lost to final host errors.
- The specification does not say whether trace sampling counts the events of
  flows outside the `TEL_MASK` and `TEL_MATCH` set, nor whether "the ring
  and the queue full" for a trace record includes a disabled ring with a full
  queue. `top_spec_ring` sends events of the selected flow only and expects
  the drop with the ring disabled.
- `spill_spec_db_install` (review D-9) failed with seed 1: its watchdog
  expired after 2,000,000 cycles with 2,101 checks passed and none failed.
  Traced with seed 1 (`+SPEC_TRACE`), the first round's doorbell of 4,096
  bytes took its fetch entry at cycle 10,723, the read data came at 11,142,
  the install ran from 11,143 to 11,194 and the entry was freed at 11,196,
  but the second doorbell was never offered. The round's wait for the
  second doorbell's cycle compared `cycle` with `hold + offset - 1`, an
  unsigned sum in which the negative offset of the first round (-8) was
  zero-extended, so the test waited about 2^32 cycles. Nothing in the RTL or
  the specification was at fault. The compare is now made in `longint`, and
  the test passes with seed 1 (`make spill_spec_db_install`, 2,358 checks):
  in 41 rounds the second doorbell came from 27 cycles before to 56 cycles
  after the last read beat, none was lost and `COUNTER[17]` took 66.
  `spill_spec_db_fail` (review D-10) passes with seed 1.
- The specification leaves some points of these tests open, so the tests
  allow for them. It does not say which doorbells of an evicted flow its
  record must hold, only that none is lost, so `spill_spec_db_evict` accepts
  the count before or after the doorbell in the record. It gives no cycle
  bound from a fetch's last failed response to the flow-failed record and to
  the ID becoming failed, so `spill_spec_db_fail` counts as rejected only the
  doorbells taken 1,000 cycles after the failure. The record of a failed
  fetch without a held count (a count of 0 and the generation of the event
  that took the entry, or 0) is read from the RTL and checked by no test. It
  says that a refused reschedule counts in `COUNTER[24]` but not in so many words
  that each refused retry does, which `top_spec_refused` assumes. The
  84-cycle attention bound and the (d + 1) x 87 figure run from the
  server's find of a bit to the op's issue, which are not seen at the ports,
  so no top-level test checks them.
- No test holds one write-back entry behind others that refill (review
  D-4). It needs evicts that come faster than the write channel drains
  their 16-beat bursts while the host takes a beat every cycle, as the miss
  bound assumes, and no such sequence has been built at the ports.
- The work flag of an evicted record carries the grant lane's backlog
  (`P - Gf`), the event lane's probing paths and inflight on any path, which
  the top's beat merge finds by comparing C and G of the merged record. A
  failed path that is not yet probing does not set the flag, as the
  specification lists only probing paths.
- With `SpillEn` a command leaves the command queue only once the spill
  unit's lookups have decided every event and doorbell that transferred up
  to the address handshake of its push, the unit answers it only with its
  stream outputs empty, and the event lane and the doorbell path then put it
  behind the beats already in their inputs. A beat held at the head of its
  stream for a fetch entry therefore also holds every command pushed after
  it, and the event and doorbell outputs are held while a command is
  answered, as for an evict.
- The formal task `ctx_reject` (`make formal-ctx_reject`) was undecided: at
  depth 4 its base case ran past 900 s beside a CI run, and at depth 2 with the
  new `RejectCountsCause_A` it timed out at 600 s on a host with a load of
  about 30. It is now built without the event lane's forward network, whose
  free rows give the merged rows no value the op's own free image cannot, and
  it is proved with `abc pdr` for all depths in 73 s. `ctx_inflight`, which
  checks the same properties with the forward network and the path unit, timed
  out at 600 s with yices after `RejectCountsCause_A` was added. It now uses
  `abc pdr` too and passes in 50 s (`make formal-ctx_inflight`).
- The event lane's evict and install ops are in the full-size synthesis of
  the event lane, which meets 2.60 ns (`doc/synthesis.rst`). An
  install's first micro-op waits in the issue register until no op of its
  slot is in flight, up to 20 cycles, and holds every op behind it.
- With the spill unit the profile valid bit of a create or modify is read
  once, by the spill command check, and the event lane takes BAD_PROFILE
  from that reading. `spill_profile_race` holds a create at the spill unit
  behind a held read while a commit clears the valid bit, and holds another
  behind a full completion queue while a commit sets it. The second case
  relies on the completion queue (16) and the order queue (9) to keep the
  create before the lanes, and the test only checks that it has left the
  command queue. The test has not been run on the design before this
  change, where by reading the RTL both cases would fail. A create that passes on a profile committed invalid before
  its op issues runs on the invalid copy's fields, as the specification now
  states.
- The spill unit's attention requests wait in a 16-entry queue for an idle
  attention port of the grant lane. That it never overflows rests on one idle
  cycle of the doorbell path's port per spill op. This was reasoned from the
  RTL and is checked by an assertion in simulation. The queue's port select
  adds a multiplexer to the attention inputs of the grant lane, on the
  run-state loops. Synthesized alone at full size (`make synth
  SYN_BLOCK=atr_spill_merge`), it adds at most 223.5 ps there, which puts
  the loops at about 1,610 ps (doorbell path) and 1,958 ps (event lane) of
  the 2,600 ps period, summed from the units' own runs. The loops have not been timed with the units
  together (`doc/synthesis.rst`, "Spill ops at the top and the residency
  marks").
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
- A check that finds a path due now re-arms within the least probe interval
  (`pcap`, "Retransmit timeout"), so a `probe_ns` below `rto_ns` brings the
  first probe forward. This is checked at the unit (`rto_paths1`,
  `rto_paths8`, phase 7, with `probe_ns` 30 us and 250 us against an
  `rto_ns` of 100 us) and at the top (`top_first_probe_short`,
  `top_first_probe_long`).
- An install that finds its slot still scheduled keeps the node and
  reschedules it to the installed flow's own due time (`top_spill_scheduled`).
  Before that change the installed flow waited for the previous occupant's
  pop, 125,004 cycles in that test, and with it the first grant comes 189
  cycles after the doorbell that fetched the flow (seed 1). The grant-lane, doorbell-path and merge
  logic of the install order (the wait for the event lane's publish, the
  event lane's slot fence, the held last-beat handshake) is in the
  full-size runs of `atr_sched`, `atr_ctx` and `atr_spill_merge`, which meet
  2.60 ns before wires. The doorbell path's part was not synthesized with
  these runs.
- The install order costs time that has not been measured. The spill unit's
  sequencer and the installing flow's doorbells wait from the last record
  beat until the grant lane has retired the install (the event lane's
  install ops and the grant lane's op, about 30 cycles by reading the RTL),
  and a timer check of the slot made due by the re-arm holds every op behind
  it in the event lane for the same time. The timer check case has no test
  at the top and is checked only by the install model.
- `atr_spill` at full size misses 2.60 ns before and after buffering
  (-3,770.2 ps and -839.1 ps, `make synth SYN_BLOCK=atr_spill
  SYN_FLIST=rtl/atr_default.f SYN_CORES=1 SYNTH_HIERARCHICAL=1`, then
  `syn/synth_buffered.tcl`), where the run before the residency banks, the
  slot reservations and the second held count met it with 324.8 ps
  buffered. The worst path runs from the sequencer's job flow through the
  doorbell lookup and the allocation to an OAI21x1 of the scanner with 38
  loads and into the record bitmap. The RTL has not been changed for it, and
  no layout has confirmed any of these figures (`doc/synthesis.rst`, "Spill
  unit").
- The miss bound (348,418 cycles), the command bound (212,394 cycles), the
  fetch-back bound (600,135 cycles) and the shares of a slot's flows on chip
  take every job of the spill sequencer within 64 cycles of its own and one
  fetch entry's replays within 512 cycles, and derive the lanes' part from
  the lanes' rules (an op of the grant lane's hold register every 99 cycles,
  an op's transit through the lanes within 113 cycles, an evicted record back
  within 1,812 cycles of its handshake and a command completed within 1,903
  cycles of its answer). None of these figures is checked on its own. The
  tests check against tighter figures, which take the lanes' part inside 64
  cycles per job (56,864, 34,656, 57,376 and 68,224 cycles for misses and
  commands, 149,248 for a fetch-back, shares of 18.15%, 12.10% and 4.03% at
  the unit and 18.82% and 4.03% at the top), and meet them, because the
  bounds let every op the lanes can hold run behind all the others and count
  every hold of the event lane's issue register that its rules allow. The
  miss bound also grows by one fetch entry's turn (68,268 cycles) for each
  further command of another slot that arrives while the miss waits.
- The residency marks of the spill unit are 8,192 flops with a decoder per
  bank and a 16-to-1 word select in the scanner's look stage. The scanner
  synthesized alone at full size (`make synth SYN_BLOCK=atr_spill_scan`)
  meets 2.60 ns with 1,155.5 ps, and the worst paths into and out of a mark
  have 1,617.6 ps and 1,307.8 ps. These are figures without wires, and the
  scanner has not been laid out.
- The top-level spill model takes an ID as failed at the host's last failed
  response, before the unit writes its ID table. An event taken in between
  would be parked and dropped by the unit but expected as a cause-11 reject.
  The directed top-level tests keep the flow quiet there. The unit testbench
  allows either outcome until the first rejected beat of the flow.
- The deadline of a failed or probing path (the probe interval in place of
  the RTO) is still found by the event lane's timer function `path_timer` in
  `atr_ctx_pkg`, which takes `PathEn` as an input, and not inside the path
  unit. With `PathEn` 0 its quarantine term is constant, so the minimal build
  keeps no logic of it.
- The fetch-back bound is measured (`spill_fetch_back_many`) with 1,024 flows
  recorded at one moment and no miss or command competing for the spill
  sequencer, as the bound assumes. Under misses the bound does not hold as
  stated, because fetch-back entries then wait behind the misses' jobs.
- The data-grant bound with a failed or probing path (`make
  formal-grant_failover`, bound 19, depth 44) passes for one flow, and the
  depth covers a flow that became healthy in the first step it can.
  Contention between flows and backpressure on `m_gnt` are not in that
  environment. On the current design (split scheduler, kept reschedules
  with their retry wait, attention turn, path choice in the path unit)
  `ownership` passes at depth 31, `publish` and `wayback` at 32, `doorbell`
  at 34, `progress` (bound 16) at 43, `probe` (bound 12) at 42 and
  `failover` at 44, and `tight` and `probetight` fail in steps 33 and 32 as
  they are meant to (`doc/formal.rst`). No proof reaches a refused
  reschedule, because the harness never fills the wheel's pool. After the
  change to the retry order of kept reschedules (`f53f8a4`), every grant
  task passes again at the same depth, and `tight` and `probetight` fail in
  steps 33 and 32. After the retry went ahead of the attention scan and
  fresh reschedules were kept only after a refusal, `ownership`,
  `progress`, `probe` and `failover` pass again at their depths and `tight`
  fails in step 33. The other four tasks were not repeated.
- Attention on a flow that waits in the wheel moves its node to a fresh one
  due at once only when `v >> 24` is more than 8 cycles ahead. This rests on
  the node never being due later than `v >> 24`. A create or install that
  finds its slot scheduled reschedules the old node to now for that reason.
  A reschedule the wheel refuses is kept and retried once 256 cycles have
  passed since the last refusal ("Refused reschedules" in the
  specification). While a reschedule is kept and the wheel's last answer was
  a refusal, fresh ones are kept at once without reaching the wheel, and kept
  slots are retried in slot order from a pointer that only retries move. Once
  the retry wait is over the next retry goes ahead of every other attention
  bit. The grant lane cannot see the wheel's pool
  margin, so the retry wait stands in for it, and while the pool stays full
  one retry within 331 cycles of the last is refused and counted in
  `COUNTER[24]` (256 to 320 cycles with no flow due). `sched_model_refused` checks the
  bound for an install and a create with the wheel contract model refusing
  (first grant 276 cycles after the last refusal, bound 320) and four kept
  creates retried in turn. `sched_model_refused_stream` checks the retry of
  every kept slot and that no fresh reschedule reaches the wheel while the
  wheel refuses. `sched_model_refused_scan` and `sched_model_refused_load`
  check the retry ahead of the scan and the drain of kept slots under a
  steady stream of moves. Because a retry goes ahead of every other
  attention bit, K kept slots draining back to back delay every other
  attention op by up to K x 95 cycles, and no test measures that delay. The limit of three probe intervals against a kept
  move (`probe_seq` counts modulo 4), the probe bound's node to spare at the
  move, and a reschedule kept in the cycle after a handover have no test. No top-level test fills the real wheel's pool, and a kept touch for a
  probe request is retried the same way but has no test of its delay.
- The kept reschedules add a bitmap of one bit per flow slot to
  `atr_sched_state`, with a read at the attention server's candidate, a
  second rotating find-first that picks the next retry, 64 registered group
  bits for the OR over the bitmap and a decode of the retry target on the
  attention scan's input. `atr_sched` with them meets 2.60 ns at full size in
  the default build with 131.3 ps (sources of `f53f8a4`, `doc/synthesis.rst`),
  down from 328.9 ps on `88a25a8`. The worst path now starts at the
  attention scan's found index. The figure of `atr_sched_state` alone above
  is from before these changes, and `repair_design` was not run on the new
  netlist.
- An attention op on a flow in the wheel now goes before the next command or
  spill op on such a flow once one has issued, so owner ops cannot keep it
  out. `sched_path8_churn` runs 400 modifies of scheduled flows back to back
  with eight probe requests of a flow in the wheel among them, and the worst
  probe request took 35 cycles to its probe grant against the stated 96 (the
  same test on the design before the change waited 1,329 cycles, until the
  modifies ran out). The churn of the review (evicts and installs of
  scheduled slots) is not run at the unit or the top.
- The event-lane attention port does not tell a probe request or a gap fall
  from any other publish, so every publish in the retire cycle of a decision
  or in S2 to S4 of it starts a touch. A touch moves
  the node only for a waiting probe or an earlier due. In `sched_storm` the
  publish phase made 584 touches, the touches of the whole test moved 9 nodes,
  and the longest hold of class choice was 4 cycles.
- The longest hold of class choice is specified as 12 cycles for a command or
  spill op on a scheduled slot. `sched_mix`, with commands among its traffic,
  measured at most 7, and the figure is reasoned rather than proven. Holds are longer while the wheel's insertion port is low or
  `m_gnt_tready` is low.
- The touch and early-pop logic of the grant lane adds a slot compare and a
  drop on the insertion queue's output, a gate from the wheel's pop result
  to `whl_ins_valid_o`, a 32-bit compare at retire for early pops and
  touches, and a sign test of `v - now` in S1. `atr_sched` with it meets
  2.60 ns at full size in the default build with 328.9 ps (596.9 ps
  buffered, `make synth SYN_BLOCK=atr_sched SYN_FLIST=rtl/atr_default.f
  SYN_PARAMS="Paths=8 PathEn=1" SYNTH_HIERARCHICAL=1`, sources of `88a25a8`).
  The path from the wheel's pop slot to `whl_ins_valid_o` takes 326.8 ps
  after the input and the touch registers have 1,428.0 ps. The scheduler is
  being split, so these figures hold for that commit only.
- Every spill test of the engine except `spill_traffic` runs with seeds 2
  and 3 as well (`<test>_seed2`, `<test>_seed3`), and all of them pass in
  the CI rehearsal of this tree. `spill_s3_w_first_seed2` once failed its
  mode check because the `w_first` slave took no data beat ahead of its
  address in that run. The slave now holds its first `awready` until a beat
  has been taken ahead of the address, which AXI allows, so every run of the
  mode has one. `spill_traffic` runs with seed 1 only in the suite (29 minutes a
  run). Run once by hand on the same image with seeds 2 and 3, it passed
  both (833,748 and 832,960 checks, worst miss 3,239 and 3,490 cycles to its
  read against 56,864).
- `top_probe_offsets` (default build) checks only what the specification
  decides. A probe request published at cycle T reaches the first decision
  of the flow that reads PARAM at T or later, so a data grant whose decision
  read PARAM at T or later must not leave ahead of the request's probe grant,
  and every request must get one. The test pairs each grant with its
  decision's PARAM read by the order of the grant queue. It used to judge a
  decision by its wheel insertion, from the earlier statement in "Latency"
  that PARAM is read at most 4 cycles before the insertion, and failed on 3
  of 2,080 requests with seed 1. Traced, each of the three decisions read
  PARAM one cycle before the request's write and retired 4 cycles after the
  read, and its insertion then waited one cycle in the insertion queue (for
  flow 3800, write at 238,473, read at 238,472, retire at 238,476, insertion
  and grant at 238,477). The RTL reads PARAM exactly 4 cycles before every
  retire, and "Latency" now says so and that an insertion can come later.
  With seed 1 the test passes (37,614 checks, `make top_probe_offsets`), and
  it prints the 3 grants whose insertion came 4 or more cycles after the
  write. A request that meets a decision after its PARAM read, or the flow
  waiting in the wheel, goes to the attention server, which moves the flow
  to a pop due at once only if `v >> 24` is more than 8 cycles ahead when
  the op issues. The specification states neither when that op issues after
  the publish nor which `v` it reads while a decision of the flow is between
  its PARAM read and its retire, so requests that wait for the flow's own
  due pop are counted and printed by how they met the flow, but not failed.
  With seed 1, 50 of 1,760 requests waited for the own due pop. One met a
  decision in flight and 49 were published with the flow already in the
  wheel, its due at least 220 cycles ahead and no reschedule refused. Those
  49 are allowed only if the attention op issued more than 212 cycles after
  the publish, which the specification does not exclude but should.
- New tests from the specification. `spill_db_gen` (review C-2) failed on
  the design before C-2 was fixed (flow 5 granted 4,096 of its 8,192 bytes)
  and passes now. `spill_create_invalid` commits a create's profile invalid
  after the create's push, and now that the command check reads `valid`
  once, as the command enters it, all 14 trials are accepted with OK, so the
  test no longer reaches a refused create. The refusal is covered by
  `spill_profile_race`. `spill_tel_parked` first checked the trace records
  against a count in beat order, which "Telemetry" no longer states (a
  parked event counts at its replay). Its model now counts the parked events
  after the later events of the other flows, and it passes (6 records, each
  the model's).
  `top_grant_bound` (review C-3) passes with seed 1: over 123 trials the
  data grant of a flow whose path opens came 8 to 11 cycles after the
  opening PARAM_PATH write (bound 27), and the other flow's node was moved by
  its gap fall during that wait in 24 trials.
- The review of the grant-lane and path-unit changes (rows E-1 to E-12 of
  the design review) left these open. The attention bound is restated, not
  met as first written: an attention op issues within 84 cycles of the
  server's last find, not 64, because an owner op that arrives late in the
  wait still goes first (E-1). The server does not keep its candidate, so a
  bit set later between the server's point and the candidate goes first, and
  a bit waits up to (d + 1) x 87 cycles for d slots between (E-6). Kept
  reschedules are now retried round robin, every kept slot within K retries
  for K slots kept during its wait, and freed nodes go to retries only (E-3).
  A kept slot whose retry finds the pool at its margin still waits for its
  next turn, so while the pool stays full and frees fewer nodes than there
  are retries, a kept reschedule can still last until its own node's due, up
  to 2.01 M cycles at 100 Mb/s. While any reschedule is kept, every fresh
  one (gap fall, probe request, create or install on a scheduled slot) waits
  its turn in the retry order, and retries go one at a time, up to 75 cycles
  apart with a pop every clock even when the wheel has nodes to spare, so
  one refusal can slow the reaction to a burst of gap falls. That rate has
  not been measured. The K x 331 bound is checked by
  `sched_model_refused_stream` only with the wheel contract model, which
  refuses at will rather than from a pool. The 84, the 75-cycle interval
  after a take with a pop every clock and the (d + 1) x 87 are derived and
  have no test. `sched_model_refused_busy` checks the 331-cycle retry
  interval with a pop every clock and the refused probe case. Of the
  top-level tests only `top_churn`, `top_attn_latency`, `top_gap_fall` and
  `top_throughput` of the minimal build have been run on that change (all
  pass), and none of them fills the real wheel's pool.
- The review of the changed specification (rows C-1 to C-10 of the design
  review) left these open. C-1 and C-4 are fixed (see above). The wheel's
  transfer walk reads its live-node copy unregistered across 32 macros
  (C-9). C-5 and D-14 are closed by the turn of a waiting miss ("Misses and
  parking"), tested at the unit only (`spill_cases`), where the modifies
  are offered back to back. At the top the command check leaves an idle
  cycle between two commands, in which a waiting miss can already take a
  free entry, so no top-level test holds a miss behind commands of its
  slot. Commands of other slots are not bounded in number by the turn: each
  may still keep the next free entry and add one T_turn to a miss. Both
  stream heads take the turn when both wait on the slot, which `spill_cases`
  builds with an event and a doorbell of two flows in host memory. The bound
  of a beat that reaches the head of its stream while a command of its slot
  is held for the other head's turn (416,686 cycles) is derived only, and no
  test builds that case. C-6 and C-7 are closed by D-4 and D-1.
- The review of the spill and telemetry changes (rows D-1 to D-14 of the
  design review) left this open in the spill unit. A fetch entry now holds
  the counts of two generations (D-11), so a late doorbell of another
  generation for a flow in host memory holds no other flow's doorbells, but a
  doorbell of a third generation for that flow still holds `s_db` for every
  flow until the flow's install, within T_fetch under the miss bound's
  conditions and without a bound otherwise. The change moved the expected
  values of the first phase of `spill_spec_db_fail` with the specification:
  the twenty doorbells of generation 1 behind the one of generation 2 now
  merge before the failure instead of waiting, so `COUNTER[18]` rises by 1
  instead of 21 and the flow-failed record carries the last count (15,360)
  instead of the ninth. `spill_cases` has a case for the stall that failed
  on the design before (the doorbell of an on-chip flow behind the late one
  not passed within 300 cycles).
- The review of the evict order, the miss turn and the kept-reschedule order
  (rows F-1 to F-8 of the design review) was made from the specification
  alone. F-1 and F-2 are settled: both stream heads take the turn, with the
  bounds restated, and a doorbell held across an evict is looked up again
  as off chip, which the RTL already did (`spill_cases`). F-3 and F-8 are
  fixed in the RTL (fresh reschedules go to the wheel again once it takes a
  retry, and the next retry goes ahead of the scan once its wait is over),
  with `sched_model_refused_load` and `sched_model_refused_scan`, which fail
  on the design before. F-4 to F-7 are answered in the specification only:
  the limit of three probe intervals against a kept move, the bound of a
  kept create or install (331 + 75 cycles per slot kept ahead of it), the
  node to spare at the move for the probe bound, and the wording. They have
  no test of their own, and the later review (G rows) questions parts of
  these answers.
- Queued wheel insertions watch the PARAM_FLOW writes, early pops take the
  due of the gap they read whichever way it moves, and the attention server
  gives its own candidate a turn after each retry (G-1 and G-3 of the design
  review). The unit tests of the grant lane listed in its notes pass on this
  RTL, `make lint` is clean, and the proofs `grant_ownership` (depth 31),
  `grant_probe` (depth 42) and `grant_progress` (depth 43) pass.
  `top_probe_offsets` passes (2,080 requests, no data grant of a decision
  that read PARAM after a request ahead of its probe grant). The three
  decisions that used to insert 4 cycles after a request's write now have
  their insertion made due at once, and the early pop that follows inserts
  12 to 13 cycles after the grant. On the merged RTL `top_incast`,
  `top_spec_refused`, `top_spec_refused_4k`, `top_pool_refused`,
  `top_throughput` and `top_paths_throughput` pass. `top_throughput` first
  failed its pacing insertion check on 8 insertions made due at once by a
  PARAM_FLOW write of an unchanged gap; the check now takes such an
  insertion when a write of the flow came in the last 64 cycles and takes v
  again from the next one (20,135 insertions checked, 7,632 skipped, grants
  on 99.36% of cycles). `top_insert_latency` runs 400 trials
  and checks 4,257 insertions with none missing an event (997 due at once).
  In 17 of them an early pop waited in the queue past a late write of its
  slot and was made due at once (`make top_insert_latency`, seed 1). No
  insertion waited there for more than one cycle, so a late write to an
  insertion held behind a reschedule or by the wheel port is reached only
  by `sched_model_insert_rule`, whose wheel holds insertions back. Synthesis of `atr_sched` was not
  run on this change. A node
  made due at once by a late write costs its flow one early pop. In
  `sched_storm`, with a publish in the retire cycle of every op of two busy
  flows, the four 100 Gb/s flows kept every spacing within 9 cycles of budget
  x gap (bound 32) and the longest hold of class choice was 4 cycles, as
  before. `top_pacing_*` were not run on this change.
- The review of the class deficit's floor, the retry ahead of the attention
  scan and the second held doorbell count (rows G-1 to G-12 of the design
  review) was made from the specification alone. G-1, G-3 and G-12 are
  fixed (see the design review), and the other rows are not. The second
  held count is not ordered
  before a following evict of its flow, which as worded can lose a doorbell
  (G-2). Fresh reschedules can
  take nodes freed between a take and the next retry (G-4). Wake grants bypass class choice,
  so a class's share through wakes does not follow its quantum, and a class
  at the floor can wait 2^25 / quantum refills for a turn (G-5). The probe
  order against data grants and the class rules cannot be checked at the
  ports from the interface specification (G-6, G-7). G-8 to G-11 are
  wording and unstated limits.
- A node made due at once by the late-write compare is decided as an
  ordinary pop once its due has come, so its grant is paced by the old gap
  and the requirements' 24 cycles from an event to the insertion that uses
  it still fail in that case (H-1 in the design review, high, reasoned from
  the specification, not run). It blocks the release with G-1, which the
  late-write compare fixes only for a node still ahead of its due.
- A stream of PARAM_FLOW writes can hit every early pop of a flow, which
  costs more than the one extra pass "Latency" states and can put the
  granting pop 9 cycles after its due (H-2).
- The move of the attention server's turn after a retry needs a wheel node,
  so a drain with one spare node per retry can keep its kept set full while
  moves come (H-3).
- The evict job's drain of the spill unit's doorbell output has no stated
  order against the residency read and no bound, and as worded can deadlock
  (H-4).
- The slot reservations of the fetch-back scanner are a 16 x 1,280-bit RAM
  (4,096 slots of a valid bit and a 4-bit tag), which layout builds tile on
  fakeregfile macros. The scanner has not been synthesized or laid out with
  it, so its area and the timing of the look stage through the tag compare
  are not known.
- `spill_fetch_back_many` takes 114,161 cycles at most and 57,085 on
  average, against 64,745 and 32,425 in an earlier run. The design before the
  slot reservation and the rotating write-back pick gives exactly the same
  figures (run on three earlier trees), so the rise came earlier, and against
  the old bound of 81,920 the test failed there. The likely cause is the
  install order, which holds the sequencer from an install's last record beat
  until the grant lane retires it, about 111 cycles per fetched-back flow in
  all against 63 before. This was not traced further. The test checks the
  earlier bound of 149,248 cycles, which counts two sequencer jobs per flow
  (D-2) but not the lanes' part, and passes against it.
- No test holds one write-back entry behind others that refill, so the
  rotating write-back pick (D-4) is checked only through the miss bounds of
  `spill_cases` and `spill_random`, which no run comes near.
- Probe grants delay data by one round trip per probe request, so a profile
  whose `probe_ns` is within a few round trips could keep a flow with several
  failed paths in probe grants. This follows from the specified rules and has
  not been run.
- `top_timer_load` (4,096 flows due together under a probe reply every
  cycle, default build) checks every timeout against `TimerBound` at the top
  and passes.
- The 8,192-cycle timer slack holds only while at most 256 timer ops fall due
  in any 8,192 cycles. Past that the specification's bound is `TimerBound` =
  `Flows` x (3 + 2 x `Paths`) + 512 cycles, 78,336 cycles (204 us) at 4,096
  flows and eight paths, because every due path is an op of its own and timer
  ops take at most one slot in two. Applying the timeouts of a flow in its
  check op would cut it, and needs a change of the event lane. The bound also
  assumes `cap` above it and a lane not stalled by the grant port, replays or
  spill ops.
- No timer op is issued between the micro-ops of a create, so with more than
  one path each create that issues while a timer op is owed adds up to
  `Paths` - 1 cycles to both timer bounds. At one create in 150 cycles they
  become 8,598 and 82,172 cycles at 4,096 flows and eight paths. The larger is
  measured in `rto_paths8`, the smaller is not run with creates.
- The write-channel rule (beats before the address handshake) and the timer
  share are checked at the unit (`hmem_*`, `evt_small`, `evt_full`,
  `rto_paths1`, `rto_paths8`). At the top, `top_throughput`,
  `top_paths_throughput`, `top_paths_fail`, `top_paths_all_fail`,
  `top_quiet_path`, every `host_*` test, `spill_s3`, `spill_backpressure`,
  `spill_after_reset` and `spill_fetch_back` were run with the change and
  pass. At the top, data
  beats are taken ahead of their address only in the `w_first` host memory
  mode (`host_*_w_first`, `spill_*_w_first`).
- While timer ops fall behind, feedback gets one slot in two, so a mass
  timeout (every flow and path at once) halves feedback acceptance for up to
  `TimerBound` cycles (52.3% of slots in `rto_paths8`). With creates waiting
  as well, feedback is only sure of one slot in `Paths` + 3 (49.4% in
  `rto_paths8` at one create in 150 cycles). Use case 1 has no such
  backlog, and `top_throughput` and `top_paths_throughput` are the check.
- `top_badfb` and `top_badfb_default` fail their stall check and are listed
  as known failures, although their small-window groups meet use case 3
  (group 1 1.1% and 5.9% above the clean group, seed 3). Over cycles 80,000
  to 120,000, 3 flows of group 1 (2 in the default build) have bytes in
  flight and make no progress, because their ACKs for every packet in flight
  were lost and no event reaches them until `rto_ns` (1 ms in the test). The
  engine recovers a lost tail only by the retransmit timeout. With `rto_ns`
  10 us (`top_badfb_timer`) such flows reopen, 1.2% of group-1 samples are
  stalled and the groups pass. A tail probe at a few round trips would need
  a timer check of every flow with bytes in flight at that interval, and
  the timers' share of the event lane carries about 256 checks in 8,192
  cycles.
- The open test's packet above the window holds on clean streams too, so at
  windows of two to three packets the flows are paced by their rate more
  than clocked by their ACKs. With both groups clean, the links of
  `top_badfb_timer` carry 92.0% of their capacity in completed bytes over the
  sampled cycles (control runs), and a flow at a floor of one packet can
  have two in flight, which adds one packet per flow to an incast's queue.
  The incast's peak bytes in flight have not been measured.
- The top-level scoreboard cannot place a timer op between a destroy's push
  and its completion, which the specification allows. It compares a command's
  writes at its completion, so a timeout there shows as a grant on a path the
  model holds closed, a PARAM_FLOW write compared against the destroy's and
  `COUNTER[28]` one above the model. No test drives that race, and
  `top_badfb_timer` turns the timers off by a profile commit before its
  drain.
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
  size `atr_sched` (512.9 ps with one path, 328.9 ps in the default build)
  and `atr_csr` (1,453.7 ps) pass at the slow corner. `atr_db` (-240.0 ps) and `atr_rto` (-398.3 ps) fail, in both cases
  on address nets that one gate drives to 64 RAM macros without buffering.
  Buffered by `repair_design` before placement they reach 771.1 ps and
  335.9 ps, which no layout has confirmed yet. The run-state loops of the
  doorbell path and the event lane have 1,427.5 ps and 1,079.4 ps of slack.
  The event lane (`atr_ctx`) meets 2.60 ns at full size in the default
  build with the spill ops, with 172.0 ps before and 199.8 ps after
  buffering (428,748 cells, 68,163 flops, 160 macros, `make synth
  SYN_BLOCK=atr_ctx SYN_FLIST=rtl/atr_default.f SYN_PARAMS="Paths=8
  FlowSpaceLog2=16 SpillEn=1 PathEn=1" SYNTH_HIERARCHICAL=1`, fourth run, on
  the sources of `88a25a8`). Its worst path ends at the read row register of
  a path bank, behind a read enable that one gate drives to 25 pins. The
  three earlier runs failed, by 221.9 ps and 290.8 ps (one path) on a
  forwarding select whose fanout ABC built as a chain of 19 buffers, which is
  now copied per field group, and by 424.7 ps on stage 7 of the rate path,
  which now takes the held rates as two carry-save vectors and has
  1,293.3 ps. These are figures without wires, and the event lane has not
  been laid out.
  The calendar wheel at full size now finishes
  synthesis (7 to 12 minutes, 102,523 cells, 624 macros) but misses 2.60 ns
  after two attempts, by 2,735.1 ps at best (`make synth SYN_BLOCK=atr_wheel
  SYNTH_HIERARCHICAL=1`, second run), and by 1,449.9 ps after
  `repair_design` (`syn/synth_buffered.tcl`) on the same netlist. Every failing path we read runs through a net that one
  flop or gate drives to 65 to 317 pins, mostly RAM macro pins (ready link
  RAM write addresses, the walker's next-RAM and live-node read addresses,
  the I2 entry registers). A third attempt drove several of those nets from
  flops and met timing on them, but ABC then mapped two list-walk loops to
  gates driving 131 pins each and the wheel came out at -3,912.8 ps
  (-3,862.5 ps buffered), so that change was not kept. See the synthesis
  notes, "Calendar wheel at full size".
- `make pnr` has not passed for the top. At the reduced layout sizes the
  design is still 489,034 cells, too large to lay out here, so the layout goes
  unit by unit. `atr_mul`, the doorbell path `atr_db` (at 32 flows) and the
  event ring unit `atr_evt` (at 32 flow slots), the RTT filter `atr_rtt`,
  the sanitize unit `atr_sanitize` (one path, at a core utilization of 20%
  because its 1,461 pins do not fit the die at 40%) and the timer unit
  `atr_rto` (32 flows, one path, at 11% for its 5,933 pins) have been laid out with
  every net routed, no DRC violation and positive setup and hold slack at both
  corners. `atr_csr` synthesizes to 92,830 cells at 32 flows, too many to
  route here in the time a run has, and its layout was stopped at global
  placement. A first layout of the telemetry unit `atr_tel` was stopped at half of detailed
  routing with 5,040 violations after four hours while its histograms were
  8,192 flops (61,786 cells). They are now four 128 x 32 RAMs on fakeregfile
  128 x 64 macros, the unit synthesizes to 5,381 cells, and its layout passed
  in 42 minutes with 7,591 cells (see the synthesis notes). The calendar
  wheel at the layout sizes (118,684 cells) passed placement and clock tree
  synthesis (+79.2 ps) but was stopped in global routing after an hour and a
  half, and a detailed route of that size needs more memory than the
  machine has beside the CI run. A second run at 8 flows (41,550 cells)
  passed global routing (+415.8 ps) and was stopped at 30% of the first
  detailed-routing pass with 1,908 violations at 9.0 GB, again for a CI run,
  so after two attempts the wheel has no routed layout (best: global route at
  8 flows). The path choice `atr_path_choose` (32 flows, eight paths,
  24,627 cells) passed global routing (+576.6 ps) and ended its first
  detailed-routing pass with 5,891 violations in 77 minutes; it was stopped
  in the second pass for a CI run. The other units have not been laid out.
- The proof "inflight never underflows" now covers timeouts, late ACKs,
  probe requests and replies and path failure (`formal-ctx_inflight`,
  k-induction), and probe grants for a flow with every path failed were
  proven within 12 cycles (`formal-grant_probe`, bounded, depth 42). The data-grant
  bound with a failed or probing path passes at depth 44 for one flow (see
  above). Formal proofs
  are bounded and shallow for the wheel (16 and 20 steps) and the grant lane
  (31 to 44 steps). `formal-grant_progress` took 24 minutes on a host with a
  load of about 20 (`formal-grant_probe` 27 minutes), so these two and
  `formal-grant_failover` have a 45-minute limit.
  See `doc/formal.rst`.
- `make formal` runs in CI, but it takes far longer than the few minutes it
  should. `make -j4 formal` took 1,785 s on a host with a load of 15 to 26,
  and `formal-grant_failover` alone took 1,394 s. Most of that time goes into
  the ownership and wake properties at depth 44, not the latency bound (see
  `doc/formal.rst`). The target was missed after two attempts (the event
  lane's reject proof restructured, the grant harness's held profiles).
- `sched_progress_fine` fails on `Progress_A` with the progress proof's bound
  of 16. The proof reaches only a flow's first grant, due at once. A later
  grant waits up to 16 cycles after its due, 8 in the fine wheel before the
  release and 8 from the pop to `m_gnt` (due at now 128, granted at 144 in
  that test). This is
  within the specification's data-grant bound of 19, which the
  `sched_failover` data tests check and pass.
- `sched_failover_probe` fails on `Progress_A` with the failover proof's bound
  of 19. A probe request met by the pop of a flow that came due from the fine
  wheel sends the probe first, and the data grant then needs a second trip
  through the wheel. Flow 0, due at now 1056, sent the probe on `m_gnt` at
  1072 and had waited 19 cycles at 1075 without its data grant. The
  specification gives 19 cycles with one probe grant
  allowed first, so either the bound or the release of such a flow must
  change. The failover proof reaches only a flow due at once.
- The grant lane's latency checks (`Progress_A`, `ProbeProgress_A`) and the
  wheel's `Progress_A` run only in their own unit tests, one flow or at most
  three nodes under the assumptions of their proofs (see "Latency checks in
  simulation" in `doc/formal.rst`). `WayBack_A` runs in every scheduler test
  but `sched_rate` and `sched_path8_rate`, which are built without the table
  checks because those pass over every flow in every cycle (about twice the
  run time of `sched_mix`). No top-level test runs the grant lane or wheel
  checkers.
- No test reaches the saturation of a telemetry bin at 2^32 - 1 counts, so
  it has been reviewed in the RTL only.
- Sticky flags drain at about one flag every five cycles, so 4,096 flagged
  slots take about 20,000 cycles to yield their coalesced records.
- The event lane stalls an epoch op for one cycle when it directly follows an
  op on the same path, rather than the op behind an epoch op.
- The synthesized top has passed one host test only. `make gls-test-min` ran
  `+TEST=idle` at 32 flows on the netlist of 549,851 cells (159 checks, none
  failed, 30,983 grants checked against the model, 34,900 cycles in 248 s).
  The top and spill areas of the harness read internal nets of the top, so
  only the host area, built alone with the define `ATR_HOST_AREA_ONLY`, can
  run on a netlist.
- `make gls-default` has not been run. Its synthesis at 4,096 flows, two
  paths and 8 + 8 wheel slots with every unit was stopped after 43 minutes,
  still in the memory passes of Yosys, and its host test (`+TEST=reset`) has
  not been run at these sizes on the RTL either (`make gls-rtl-default`).
- `make pnr` does not run in CI. A clean run of `.ci/run` on eight cores
  with the tests instrumented for coverage took 1,952 s (33 minutes): 334
  tests passed, the 4 known failures failed as listed, the 14 formal tasks
  gave their expected verdicts, 46 of 48 mutant faults were killed and 2
  waived, and both builds met the coverage targets with every cover point
  hit. Lint was done at 9 s, elaboration at 99 s, formal at 822 s, the
  tests at 1,910 s, coverage at 1,936 s and the mutants at 1,951 s. The run
  misses its half-hour target, as lint, test and elaboration together miss
  ten minutes. The longest jobs were `spill_traffic` (853 s instrumented),
  `grant_failover` (590 s), the two top-level images (364 and 499 s to
  build), `ctx_paths8` (429 s to build) and `top_pacing_1g` (413 s).
  `top_pacing_1g` needs 7.9 million cycles for its 10,000 grants, because
  256 bytes is the smallest quantum a profile takes. The RTL evaluation
  takes 73% of a shortened `spill_traffic` profile, led by the wide flow rows of the event lane, so a faster run
  needs a faster model of the event lane. The testbench of the event lane
  inlines eight copies of `model_command` into one initial-block function
  of about 204,000 lines, which is built at -O0 for every ctx test and
  mutant.
- Coverage is measured over the full suite in CI (see above and
  `doc/verification.rst`, "Coverage"). In the run above the lowest units are
  `evt` at 96.8% of branches (both builds) and `spill` at 99.0% of lines and
  97.9% of branches, and every one of the 74 cover points is hit by some
  test of either build.
- Instrumented builds turn off Verilator's UNOPTFLAT warning, because the
  line points split the spill unit's allocation handshake into pieces that
  Verilator takes for a combinational loop. Plain builds keep the warning.
- Unit tests count towards both builds, so a branch of one build's parameters
  that a unit test reaches at other parameters counts for both.
- While kept reschedules drain, the attention server serves nothing but the
  next retry, so a wake waits behind the retries ahead of it. In
  `top_spec_kept_drain` an idle flow rung during the drain of 204 kept slots
  had its first grant 1,767 cycles after its doorbell, against 14 cycles
  outside the drain. The specification allows up to K x 95 cycles (19,518
  there), and the test checks that figure only. The doorbell's own latency
  to the attention bit has no figure, so the test takes the 24 cycles of
  an event.
- The specification does not say where coarse periods start. The
  period-edge tests take them at multiples of 4,096 of `now`, and the first
  grant of a refused create came 25 and 52 cycles after the start of the
  period before its freeing node's due. A test that takes periods from an
  origin more than 25 cycles later would find that grant too early.
- Probe requests during a drain of kept reschedules, or behind 4,095 set
  attention bits, are not tested at the ports. They need a probing flow in
  the default build beside the pool setup of the minimal-build tests.
- A doorbell that needs a fetch entry while its slot is fetched for another
  ID is taken from `s_db` at once and held inside, and `s_db_tready_o` then
  stays low for the beats behind it (`spill_spec_db_second`). "Misses and
  parking" says the doorbell waits at the head of the stream with ready low,
  which reads as the port but holds only for the next beat.
- A destroy of a failed ID is completed by the spill unit without the lanes,
  so it takes no count of the grants queued on `m_gnt`, and a grant of that
  generation held behind a stall can follow its completion, against
  "Ordering where requests meet" (J-3). No test builds it.
- A `v` left 2^32 - 2^25 to 2^32 cycles behind `now` (an idle time of 11.10
  to 11.18 s, modulo 2^32 cycles) reads as up to 2^25 cycles ahead, and a
  wake or install then holds the flow until that due, up to 87 ms (J-8). The
  specification states the limit.
- A stalled grant port holds installs, creates into an evicted slot and,
  through the evict job, both streams for as long as it lasts, because the
  grant lane takes an evict only while it issues ops. The specification
  states it. The same stall holds the slot of a command in the grant lane,
  whose completion waits for the lane to issue again. Only `ctx_spill`
  covers a create into an occupied slot with the grant lane slow, no
  top-level test with `m_gnt` stalled.
- A command waits in the command queue while any beat that transferred
  before its push is held at the spill lookup, so commands of other slots
  wait on that miss, and the spill unit holds its stream outputs for at
  least one cycle for every command it answers. The cost in feedback
  throughput under a stream of commands is not measured.
- `spill_traffic` is slower since the evict waits for its place in the
  doorbell path and the install for the evicted record. It ends after 7.0
  million of its 8 million watchdog cycles (5.9 million before), and its
  traffic phase accepts feedback on 10.16% of offered cycles over 3,444,281
  cycles (11.42% over 3,159,835 before).
- Synthesis has not been run on `atr_db`, `atr_ctx`, `atr_csr`, `atr_spill`,
  `atr_spill_pick` or `atr_sched_retire` since the evict place, the install
  wait, the command holds, the command queue's beat counts and the destroy's
  grant count were added, nor on `atr_sched_decide` since its open test took
  the packet allowance in carry-save form. The spill unit's allocation path, which gained
  nine 12-bit slot compares, already missed 2.60 ns.
- The Murphi spill model runs commands atomically and does not hold a
  command's slot until the lanes have carried it out.
- A flow's class made no difference at the grant port in two trial setups
  at the ports (three flows on a port ready on 2% of cycles, nine flows at
  full rate), where "Data-grant bound" suggests a lone class takes turns of
  its own. The trials were not kept and no test covers class shares at the
  top level, so `spill_order_modify_evict` checks the modified quantum but
  not the class.
- Deliberate SVA fault S09 names a line of `atr_sched_retire.sv` that no
  longer holds its text, and `make sva-faults` reports it as a line gone.
