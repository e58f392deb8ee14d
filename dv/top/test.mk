# HARNESS
# One testbench for every top-level test, built once per build as top_min and top_default. The
# host and spill areas are included from dv/host and dv/spill, and a test picks its area with
# +AREA= (see I_AREAS in the Makefile). The spill area exists in builds with spill only.
TOP_TB_FILES := dv/unit/common/atr_tb_pkg.sv dv/model/atr_model_pkg.sv dv/top/atr_top_if.sv \
                dv/top/atr_top_tb_pkg.sv dv/host/atr_host_tb_pkg.sv dv/top/tb_atr_top.sv
# Both images compile the default build's file list. The spill area names spill modules that
# the minimal list leaves out, and Verilator resolves the names even where the area is not
# elaborated.
TOP_TB_SRCS := -f rtl/atr_default.f $(TOP_TB_FILES)
# The host memory packages mix 32-bit sizes with 64-bit addresses, so width warnings are off.
TOP_TB_FLAGS := -Wno-WIDTH +incdir+dv
# The host area alone, without the hierarchical reads of the others, for a netlist in place of
# the engine (make gls-rtl-B and gls-B).
HOST_AREA_SRCS = -f rtl/atr_$(1).f $(TOP_TB_FILES)
HOST_AREA_FLAGS := $(TOP_TB_FLAGS) +define+ATR_HOST_AREA_ONLY

# MINIMAL BUILD TESTS
# Each runs one +TEST= of one shared build. WATCHDOG is in cycles, TIMEOUT in seconds.
TOP_TESTS := top_regs top_reset top_doorbell top_throughput top_incast top_corner top_badfb \
             top_badfb_timer top_race_db top_race_ack top_churn top_doorbell_dup top_profile \
             top_event_lane top_reset_first top_triple top_reset_timers \
             top_pacing_1g top_pacing_10g top_pacing_100g top_pacing_400g top_pacing_400g_4k \
             top_pacing_800g top_pacing_800g_4k top_attn_latency top_gap_fall top_insert_latency
TESTS += $(TOP_TESTS)
IMAGES += top_min
top_min_TOP := tb_atr_top
top_min_SRCS := $(TOP_TB_SRCS)
top_min_FLAGS := $(TOP_TB_FLAGS)
top_min_AREAS := top host
$(foreach t,$(TOP_TESTS),$(eval $(t)_IMAGE := top_min))

top_regs_PLUSARGS := +TEST=regs
top_reset_PLUSARGS := +TEST=reset
top_doorbell_PLUSARGS := +TEST=doorbell
top_throughput_PLUSARGS := +TEST=throughput
top_throughput_TIMEOUT := 600
top_incast_PLUSARGS := +TEST=incast
top_incast_TIMEOUT := 600
top_corner_PLUSARGS := +TEST=corner
top_corner_TIMEOUT := 600
# Use case 3 on an 8-flow bottleneck, then at small windows with two groups of 16 flows on
# bottlenecks of their own, the ACKs of one group replaced by bad beats. +CASE=phases or
# +CASE=groups runs one of the two.
top_badfb_PLUSARGS := +TEST=badfb
top_badfb_TIMEOUT := 900
top_badfb_SEED := 3
# The groups again with rto_ns 10 us, four runs with group 1's ACKs replaced and four with
# both groups clean.
top_badfb_timer_PLUSARGS := +TEST=badfb +CASE=timer
top_badfb_timer_TIMEOUT := 600
top_badfb_timer_SEED := 3

# Quanta are chosen so that 10,000 grants fit the run time. At 1 and 10 Gb/s they are the
# smallest a profile takes (256 bytes), which at 1 Gb/s is still 7.9 million cycles. The largest
# (64 KiB) is run at 800 Gb/s.
top_pacing_1g_PLUSARGS := +TEST=pacing +RATE=1 +QLOG=8 +WATCHDOG=9000000
top_pacing_1g_TIMEOUT := 1800
top_pacing_10g_PLUSARGS := +TEST=pacing +RATE=10 +QLOG=8
top_pacing_10g_TIMEOUT := 900
top_pacing_100g_PLUSARGS := +TEST=pacing +RATE=100 +QLOG=12
top_pacing_100g_TIMEOUT := 900
top_pacing_400g_PLUSARGS := +TEST=pacing +RATE=400 +QLOG=14
top_pacing_400g_TIMEOUT := 1200
top_pacing_400g_4k_PLUSARGS := +TEST=pacing +RATE=400 +QLOG=12
top_pacing_800g_PLUSARGS := +TEST=pacing +RATE=800 +QLOG=16
top_pacing_800g_TIMEOUT := 900
top_pacing_800g_4k_PLUSARGS := +TEST=pacing +RATE=800 +QLOG=12

# DIRECTED TESTS
top_race_db_PLUSARGS := +TEST=race_db
top_race_ack_PLUSARGS := +TEST=race_ack
top_churn_PLUSARGS := +TEST=churn
top_churn_TIMEOUT := 600
top_doorbell_dup_PLUSARGS := +TEST=doorbell_dup
top_profile_PLUSARGS := +TEST=profile
top_event_lane_PLUSARGS := +TEST=event_lane
top_reset_first_PLUSARGS := +TEST=reset_first

# TIMERS
top_triple_PLUSARGS := +TEST=triple
top_reset_timers_PLUSARGS := +TEST=reset_timers

# GRANT LATENCY
# Two busy flows hit by a doorbell and a publish in every cycle beside a paced flow, and a gap
# fall published at every offset around a grant of a flow waiting in the wheel.
top_attn_latency_PLUSARGS := +TEST=attn_latency
top_attn_latency_TIMEOUT := 900
top_gap_fall_PLUSARGS := +TEST=gap_fall
top_gap_fall_TIMEOUT := 900
# Every wheel insertion of a paced flow and of slow flows against the 24-cycle rule, with gap
# changes published in the stages of an early pop and while its insertion waits.
top_insert_latency_PLUSARGS := +TEST=insert_latency
top_insert_latency_TIMEOUT := 900

# DEFAULT BUILD TESTS
# The same testbench on the default build's parameters. The suite keeps flow IDs below 4,096,
# where each ID has a slot of its own, so nothing spills and the ring stays off.
IMAGES += top_default
top_default_TOP := tb_atr_top
top_default_SRCS := $(TOP_TB_SRCS)
top_default_FLAGS := $(TOP_TB_FLAGS) $(addprefix -G,$(PARAMS_default))
top_default_AREAS := top host spill

# Every minimal-build test that applies runs here under the same name with _default.
DEFAULT_SUITE := top_regs top_reset top_doorbell top_throughput top_incast top_corner top_badfb \
                 top_badfb_timer top_race_db top_race_ack top_churn top_doorbell_dup top_profile \
                 top_event_lane top_reset_first top_triple top_reset_timers top_pacing_100g \
                 top_pacing_800g top_attn_latency top_gap_fall
DEFAULT_TESTS := $(DEFAULT_SUITE:%=%_default) top_paths_fail top_paths_all_fail top_quiet_path \
                 top_paths_throughput top_swrr top_spill_alias top_spill_scheduled \
                 top_probe_offsets top_timer_load top_first_probe_short top_first_probe_long
TESTS += $(DEFAULT_TESTS)
$(foreach t,$(DEFAULT_TESTS),$(eval $(t)_IMAGE := top_default))
$(foreach t,$(DEFAULT_SUITE),$(eval $(t)_default_PLUSARGS := $$($(t)_PLUSARGS)))
$(foreach t,$(DEFAULT_SUITE),$(eval $(t)_default_TIMEOUT := $$($(t)_TIMEOUT)))
$(foreach t,$(DEFAULT_SUITE),$(eval $(t)_default_SEED := $$($(t)_SEED)))
# Path failures on four paths under grant backpressure leave over a hundred credit states that
# fit one grant, and the true one must not be dropped.
top_reset_timers_default_PLUSARGS += +CREDIT_STATES=4096

# PATHS
# Timeouts of several paths within the publish lag leave many credit states that fit the grants.
# With every path down, up to 42,443 of them fit one grant of top_paths_all_fail.
top_paths_fail_PLUSARGS := +TEST=paths_fail +WATCHDOG=1500000 +CREDIT_STATES=4096
top_paths_fail_TIMEOUT := 600
top_paths_all_fail_PLUSARGS := +TEST=paths_all_fail +WATCHDOG=1500000 +CREDIT_STATES=65536
top_paths_all_fail_TIMEOUT := 600
top_quiet_path_PLUSARGS := +TEST=quiet_path +WATCHDOG=1200000
top_quiet_path_TIMEOUT := 1800
top_paths_throughput_PLUSARGS := +TEST=throughput +PATHS=8
top_paths_throughput_TIMEOUT := 900
top_swrr_PLUSARGS := +TEST=swrr +WATCHDOG=1500000
top_swrr_TIMEOUT := 600

# A probe request at every offset around a data grant, 4,096 timers due together under full
# feedback load, and the first probe after a failure with probe_ns below and above rto_ns.
top_probe_offsets_PLUSARGS := +TEST=probe_offsets +WATCHDOG=1500000
top_probe_offsets_TIMEOUT := 900
top_timer_load_PLUSARGS := +TEST=timer_load +WATCHDOG=2000000
top_timer_load_TIMEOUT := 1200
top_first_probe_short_PLUSARGS := +TEST=first_probe +PROBE_NS=10000 +RTO=50000
top_first_probe_short_TIMEOUT := 600
top_first_probe_long_PLUSARGS := +TEST=first_probe +PROBE_NS=80000 +RTO=50000
top_first_probe_long_TIMEOUT := 600

# SPILL
# A flow above 4,095 shares the slot of a live low flow for its whole life.
top_spill_alias_PLUSARGS := +TEST=spill_alias +WATCHDOG=2000000
top_spill_alias_TIMEOUT := 900
# An install that finds its slot still scheduled, because the evicted flow's node has not popped.
top_spill_scheduled_PLUSARGS := +TEST=spill_scheduled +WATCHDOG=1500000
top_spill_scheduled_TIMEOUT := 900

# DATA-GRANT BOUND
# A flow whose window opens while another waits in the wheel with a gap fall published around
# it, at every offset from 20 beats before to 20 after.
TESTS += top_grant_bound
top_grant_bound_IMAGE := top_default
top_grant_bound_PLUSARGS := +TEST=grant_bound +WATCHDOG=2000000
top_grant_bound_TIMEOUT := 900

# REFUSED RESCHEDULE
# Every slot waits in the wheel with a stale node beside it, so the reschedule of a create is
# refused until one stale node pops, and the first grant is checked against that pop.
TESTS += top_spec_refused
top_spec_refused_IMAGE := top_min
top_spec_refused_PLUSARGS := +TEST=spec_refused +WATCHDOG=3000000
top_spec_refused_TIMEOUT := 1800
# The same with 4 KiB quanta at a sixteenth of the rates, so the waits are the same.
TESTS += top_spec_refused_4k
top_spec_refused_4k_IMAGE := top_min
top_spec_refused_4k_PLUSARGS := +TEST=spec_refused +QLOG=12 +WATCHDOG=3000000
top_spec_refused_4k_TIMEOUT := 1800

# SANITIZING, DOORBELLS AND THE EVENT RING AT THE PORTS
# Every reject cause and doorbell counter at its bounds, one beat at a time, on both builds.
# The ring test runs on the default build only, which has the telemetry and path units.
SPEC_PORT_TESTS := top_spec_reject top_spec_doorbell
TESTS += $(SPEC_PORT_TESTS) $(SPEC_PORT_TESTS:%=%_default) top_spec_ring
$(foreach t,$(SPEC_PORT_TESTS),$(eval $(t)_IMAGE := top_min))
$(foreach t,$(SPEC_PORT_TESTS),$(eval $(t)_default_IMAGE := top_default))
top_spec_reject_PLUSARGS := +TEST=spec_reject +MAX_MESSAGES=200
top_spec_reject_default_PLUSARGS := $(top_spec_reject_PLUSARGS)
top_spec_doorbell_PLUSARGS := +TEST=spec_doorbell +MAX_MESSAGES=200
top_spec_doorbell_default_PLUSARGS := $(top_spec_doorbell_PLUSARGS)
top_spec_ring_IMAGE := top_default
top_spec_ring_PLUSARGS := +TEST=spec_ring +MAX_MESSAGES=200
top_spec_ring_TIMEOUT := 600

# POOL USED UP BY MOVES
# A quarter of the slots, each moved four times by modifies, leave the wheel no node to spare,
# so one more move is refused and retried.
TESTS += top_pool_refused
top_pool_refused_IMAGE := top_min
top_pool_refused_PLUSARGS := +TEST=pool_refused +WATCHDOG=2000000
top_pool_refused_TIMEOUT := 900

# KEPT RESCHEDULES DRAINING AND A DUE AT A PERIOD EDGE
# A refused create and 203 touches kept behind it drain as stale nodes are freed, with idle
# flows rung across the drain, and a refused create whose freeing stale node is due 24 cycles
# after a coarse-period edge of now, or 40 before one.
TESTS += top_spec_kept_drain top_spec_coarse_edge top_spec_coarse_edge_before
top_spec_kept_drain_IMAGE := top_min
top_spec_kept_drain_PLUSARGS := +TEST=spec_kept_drain +WATCHDOG=3000000
top_spec_kept_drain_TIMEOUT := 1800
top_spec_coarse_edge_IMAGE := top_min
top_spec_coarse_edge_PLUSARGS := +TEST=spec_coarse_edge +EDGE_OFFSET=24 +WATCHDOG=3000000
top_spec_coarse_edge_TIMEOUT := 1800
top_spec_coarse_edge_before_IMAGE := top_min
top_spec_coarse_edge_before_PLUSARGS := +TEST=spec_coarse_edge +EDGE_OFFSET=-40 +WATCHDOG=3000000
top_spec_coarse_edge_before_TIMEOUT := 1800

# GRANT SPACING AFTER A WAKE, DESTROYS WITH GRANTS QUEUED AND THE OPEN TEST
# A lone 800 Gb/s flow woken 64 times with two quanta, 200 destroys of a backlogged flow
# beside 48 busy flows with m_gnt stalled or throttled, and fixed windows filled without ACKs
# up to the open test's bound for six profiles, on both builds.
SPEC_GRANT_TESTS := top_spec_wake top_spec_destroy_stall top_spec_open
TESTS += $(SPEC_GRANT_TESTS) $(SPEC_GRANT_TESTS:%=%_default)
$(foreach t,$(SPEC_GRANT_TESTS),$(eval $(t)_IMAGE := top_min))
$(foreach t,$(SPEC_GRANT_TESTS),$(eval $(t)_default_IMAGE := top_default))
top_spec_wake_PLUSARGS := +TEST=spec_wake +WATCHDOG=300000
top_spec_wake_default_PLUSARGS := $(top_spec_wake_PLUSARGS)
top_spec_destroy_stall_PLUSARGS := +TEST=spec_destroy_stall +WATCHDOG=800000
top_spec_destroy_stall_TIMEOUT := 900
top_spec_destroy_stall_default_PLUSARGS := $(top_spec_destroy_stall_PLUSARGS)
top_spec_destroy_stall_default_TIMEOUT := 900
top_spec_open_PLUSARGS := +TEST=spec_open
top_spec_open_default_PLUSARGS := $(top_spec_open_PLUSARGS)
