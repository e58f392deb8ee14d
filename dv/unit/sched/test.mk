SCHED_SRCS := -f rtl/atr_common.f rtl/pkg/atr_pkg.sv rtl/event/atr_ctx_pkg.sv \
              rtl/grant/atr_sched_pkg.sv rtl/host/atr_spill_pkg.sv rtl/grant/atr_sched_drr.sv rtl/grant/atr_sched_pace.sv \
              rtl/grant/atr_sched_state.sv rtl/path/atr_path_choose.sv rtl/grant/atr_sched_decide.sv \
              rtl/grant/atr_sched_issue.sv \
              rtl/grant/atr_sched_retire.sv rtl/grant/atr_sched_record.sv \
              rtl/grant/atr_sched.sv \
              rtl/grant/atr_wheel_pkg.sv rtl/grant/atr_wheel_walk.sv rtl/grant/atr_wheel_free.sv \
              rtl/grant/atr_wheel_ready.sv rtl/grant/atr_wheel_coarse.sv rtl/grant/atr_wheel.sv \
              +incdir+dv/unit/sched dv/unit/common/atr_tb_pkg.sv dv/model/atr_model_pkg.sv \
              dv/unit/sched/tb_atr_sched.sv \
              formal/atr_grant_sva.sv formal/atr_grant_bind.sv \
              --replication-limit 1048576
# The table checks keep packed per-flow copies of the tables, up to 4,096 x 32 bits at 4,096
# flows and 256 x 8 x 32 with eight paths, and a reset of one is a fill of that many bits, above
# Verilator's default replication limit.

# With the real wheel, from one image
SCHED_WHEEL_TESTS := drr gating stall commands mix reset paths probe spill storm late wake_spacing \
                     evict_churn destroy_held
IMAGES += sched_min
sched_min_TOP := tb_atr_sched
sched_min_SRCS := $(SCHED_SRCS)
sched_min_FLAGS := -GREAL_WHEEL=1 -GFLOWS=256
TESTS += $(SCHED_WHEEL_TESTS:%=sched_%)
$(foreach t,$(SCHED_WHEEL_TESTS),$(eval sched_$(t)_IMAGE := sched_min))
$(foreach t,$(SCHED_WHEEL_TESTS),$(eval sched_$(t)_PLUSARGS := +test=$(t)))

# The rate tests run for millions of cycles, so they are built without the table checks, which
# pass over every flow in every cycle
TESTS += sched_rate
sched_rate_TOP := tb_atr_sched
sched_rate_SRCS := $(SCHED_SRCS)
sched_rate_FLAGS := -GREAL_WHEEL=1 -GFLOWS=256 -GTABLE_CHECKS=0
sched_rate_PLUSARGS := +test=rate
sched_rate_TIMEOUT := 900
sched_mix_SEED := 2

# With the wheel contract model: jitter, refusals, insertion backpressure, other pop latencies
TESTS += sched_model_mix sched_model_mix_lat1 sched_model_gating_lat3
sched_model_mix_TOP := tb_atr_sched
sched_model_mix_SRCS := $(SCHED_SRCS)
sched_model_mix_FLAGS := -GFLOWS=4096 -GPOP_LATENCY=3
sched_model_mix_PLUSARGS := +test=mix
sched_model_mix_SEED := 3
sched_model_mix_TIMEOUT := 900
sched_model_mix_lat1_TOP := tb_atr_sched
sched_model_mix_lat1_SRCS := $(SCHED_SRCS)
sched_model_mix_lat1_FLAGS := -GFLOWS=256 -GPOP_LATENCY=1
sched_model_mix_lat1_PLUSARGS := +test=mix
sched_model_mix_lat1_SEED := 3
sched_model_gating_lat3_IMAGE := sched_model
sched_model_gating_lat3_PLUSARGS := +test=gating

# The gating and refusal tests share one build of the model wheel at 256 flows, pop latency 3
IMAGES += sched_model
sched_model_TOP := tb_atr_sched
sched_model_SRCS := $(SCHED_SRCS)
sched_model_FLAGS := -GFLOWS=256 -GPOP_LATENCY=3

# Reschedules refused for a while, then taken: kept and retried (model wheel)
TESTS += sched_model_refused
sched_model_refused_IMAGE := sched_model
sched_model_refused_PLUSARGS := +test=refused

# Refused touches faster than the retry wait, with a kept create (model wheel)
TESTS += sched_model_refused_stream
sched_model_refused_stream_IMAGE := sched_model
sched_model_refused_stream_PLUSARGS := +test=refused_stream

# The retry goes ahead of the attention scan, and kept slots drain under a steady load of moves
# (model wheel)
TESTS += sched_model_refused_scan sched_model_refused_load
sched_model_refused_scan_IMAGE := sched_model
sched_model_refused_scan_PLUSARGS := +test=refused_scan
sched_model_refused_load_IMAGE := sched_model
sched_model_refused_load_PLUSARGS := +test=refused_load

# Forty kept slots drain while an idle flow gets a doorbell (model wheel)
TESTS += sched_model_refused_drain
sched_model_refused_drain_IMAGE := sched_model
sched_model_refused_drain_PLUSARGS := +test=refused_drain

# Gap writes in the stages of an early pop and while insertions wait (model wheel)
TESTS += sched_model_insert_rule
sched_model_insert_rule_IMAGE := sched_model
sched_model_insert_rule_PLUSARGS := +test=insert_rule

# Retries while the wheel pops every clock, and a kept touch for a probe request (model wheel)
TESTS += sched_model_refused_busy
sched_model_refused_busy_TOP := tb_atr_sched
sched_model_refused_busy_SRCS := $(SCHED_SRCS)
sched_model_refused_busy_FLAGS := -GFLOWS=256 -GPOP_LATENCY=3 -GPATHS=8 -GPATH_EN=1
sched_model_refused_busy_PLUSARGS := +test=refused_busy

# Grant and probe latency at the sizes of the proofs (16 flows, 2 paths, 8 + 8 wheel slots), one
# flow under the proofs' assumptions, each image with the bounds of one proof: progress (16),
# failover (19, with the probe bound of 12 beside it) and probe (12 alone)
SCHED_BOUND_FLAGS := -GREAL_WHEEL=1 -GFLOWS=16 -GPATHS=2 -GPATH_EN=1 -GFINE_SLOTS=8 \
                     -GCOARSE_SLOTS=8
IMAGES += sched_progress sched_failover sched_probe_bound
sched_progress_TOP := tb_atr_sched
sched_progress_SRCS := $(SCHED_SRCS)
sched_progress_FLAGS := $(SCHED_BOUND_FLAGS) -GPROGRESS_BOUND=16
sched_failover_TOP := tb_atr_sched
sched_failover_SRCS := $(SCHED_SRCS)
sched_failover_FLAGS := $(SCHED_BOUND_FLAGS) -GPROGRESS_BOUND=19 -GPROBE_BOUND=12
sched_probe_bound_TOP := tb_atr_sched
sched_probe_bound_SRCS := $(SCHED_SRCS)
sched_probe_bound_FLAGS := $(SCHED_BOUND_FLAGS) -GPROBE_BOUND=12
TESTS += sched_progress_fine sched_failover_fine sched_failover_coarse sched_failover_slow \
         sched_failover_probe sched_failover_blocked sched_probe_bound_blocked
sched_progress_fine_IMAGE := sched_progress
sched_progress_fine_PLUSARGS := +test=bound +rate=800
sched_failover_fine_IMAGE := sched_failover
sched_failover_fine_PLUSARGS := +test=bound +rate=800
sched_failover_coarse_IMAGE := sched_failover
sched_failover_coarse_PLUSARGS := +test=bound +rate=100
sched_failover_slow_IMAGE := sched_failover
sched_failover_slow_PLUSARGS := +test=bound +rate=1 +rounds=40
sched_failover_probe_IMAGE := sched_failover
sched_failover_probe_PLUSARGS := +test=bound_probe
sched_failover_blocked_IMAGE := sched_failover
sched_failover_blocked_PLUSARGS := +test=bound_blocked
sched_probe_bound_blocked_IMAGE := sched_probe_bound
sched_probe_bound_blocked_PLUSARGS := +test=bound_blocked

# Default build: eight paths with the path unit, from one image
SCHED_PATH_TESTS := gating commands mix paths probe spill storm late churn wake_spacing \
                    evict_churn destroy_held
IMAGES += sched_path8
sched_path8_TOP := tb_atr_sched
sched_path8_SRCS := $(SCHED_SRCS)
sched_path8_FLAGS := -GREAL_WHEEL=1 -GFLOWS=256 -GPATHS=8 -GPATH_EN=1
TESTS += $(SCHED_PATH_TESTS:%=sched_path8_%)
$(foreach t,$(SCHED_PATH_TESTS),$(eval sched_path8_$(t)_IMAGE := sched_path8))
$(foreach t,$(SCHED_PATH_TESTS),$(eval sched_path8_$(t)_PLUSARGS := +test=$(t)))
TESTS += sched_path8_rate
sched_path8_rate_TOP := tb_atr_sched
sched_path8_rate_SRCS := $(SCHED_SRCS)
sched_path8_rate_FLAGS := -GREAL_WHEEL=1 -GFLOWS=256 -GPATHS=8 -GPATH_EN=1 -GTABLE_CHECKS=0
sched_path8_rate_PLUSARGS := +test=rate
sched_path8_rate_TIMEOUT := 900
sched_path8_mix_SEED := 2

# Class choice alone against a model of its rules, with random traffic and with every flow of
# one class woken while another holds the turn
IMAGES += sched_drr_unit
sched_drr_unit_TOP := tb_atr_sched_drr
sched_drr_unit_SRCS := -f rtl/atr_common.f rtl/pkg/atr_pkg.sv rtl/grant/atr_sched_pkg.sv \
                       rtl/grant/atr_sched_drr.sv $(COMMON_TB) dv/unit/sched/tb_atr_sched_drr.sv
TESTS += sched_drr_random sched_drr_wakes
sched_drr_random_IMAGE := sched_drr_unit
sched_drr_random_PLUSARGS := +test=random
sched_drr_wakes_IMAGE := sched_drr_unit
sched_drr_wakes_PLUSARGS := +test=wakes
