# The spill area of the top-level harness, on its default image. WATCHDOG is in cycles, TIMEOUT
# in seconds.
SPILL_TESTS := spill_idle spill_traffic spill_fetch_back spill_after_reset spill_s1 spill_s2 \
               spill_s3 spill_s4 spill_s5 spill_s6 spill_s7 spill_s9 spill_s10 spill_s11 spill_s13 \
               spill_offchip_cmd spill_reuse spill_held_gen spill_by_id spill_backpressure spill_residency \
               spill_fetch_back_many spill_traffic_small
TESTS += $(SPILL_TESTS)
$(foreach t,$(SPILL_TESTS),$(eval $(t)_IMAGE := top_default))
$(foreach t,$(SPILL_TESTS),$(eval $(t)_PLUSARGS := +TEST=$(patsubst spill_%,%,$(t))))

spill_traffic_PLUSARGS := +TEST=traffic +IDS=65536 +ROUNDS=40000 +WATCHDOG=8000000
spill_traffic_TIMEOUT := 3600
spill_traffic_small_PLUSARGS := +TEST=traffic +IDS=16384 +ROUNDS=10000 +WATCHDOG=4000000
spill_traffic_small_TIMEOUT := 900
spill_fetch_back_PLUSARGS := +TEST=fetch_back +WATCHDOG=1000000
spill_fetch_back_TIMEOUT := 900
spill_residency_PLUSARGS := +TEST=residency +WATCHDOG=2000000
spill_residency_TIMEOUT := 1800
spill_fetch_back_many_PLUSARGS := +TEST=fetch_back_many +WATCHDOG=3000000
spill_fetch_back_many_TIMEOUT := 1800

# The host memory and spill model against a scripted master, without the engine.
TESTS += spill_selftest
spill_selftest_TOP := tb_spill_selftest
spill_selftest_SRCS := rtl/pkg/atr_pkg.sv dv/unit/common/atr_tb_pkg.sv dv/model/atr_model_pkg.sv \
                       dv/top/atr_top_if.sv dv/top/atr_top_tb_pkg.sv dv/host/atr_host_tb_pkg.sv \
                       dv/spill/tb_spill_selftest.sv
spill_selftest_FLAGS := -Wno-WIDTH

# Random traffic over 8,192 IDs, short enough to run in every host memory mode.
spill_mix_IMAGE := top_default
spill_mix_PLUSARGS := +TEST=traffic +IDS=8192 +ROUNDS=4000
spill_mix_TIMEOUT := 900
TESTS += spill_mix

# Write-backs and ring records in flight together, their responses returned youngest first.
TESTS += spill_wb_ring
spill_wb_ring_IMAGE := top_default
spill_wb_ring_PLUSARGS := +TEST=wb_ring +HOST=reorder
spill_wb_ring_TIMEOUT := 900

# The same against the plain slave.
TESTS += spill_wb_ring_plain
spill_wb_ring_plain_IMAGE := top_default
spill_wb_ring_plain_PLUSARGS := +TEST=wb_ring +HOST=plain
spill_wb_ring_plain_TIMEOUT := 900

# The same tests against the other behaviours of the host memory slave (+HOST=).
SPILL_MODES := aw_after_w w_first fast slow reorder
SPILL_MODE_TESTS := spill_s3 spill_backpressure spill_mix
$(foreach m,$(SPILL_MODES),$(foreach t,$(SPILL_MODE_TESTS),$(eval $(call RERUN_TEST,top_default,$(t),$(t)_$(m)))$(eval $(t)_$(m)_PLUSARGS += +HOST=$(m))))

# Trace sampling with events parked on misses, and the profile valid bit changed between the
# command check and the lanes.
TESTS += spill_sample spill_profile_race
spill_sample_IMAGE := top_default
spill_sample_PLUSARGS := +TEST=sample
spill_sample_TIMEOUT := 900
spill_profile_race_IMAGE := top_default
spill_profile_race_PLUSARGS := +TEST=profile_race

# Doorbells of a wrong and of an older generation held for a flow in host memory, a create on
# a profile made invalid while the create waits for its slot, and trace records sampled while
# events of a missing flow are parked.
SPILL_NEW_TESTS := spill_db_gen spill_create_invalid spill_tel_parked
TESTS += $(SPILL_NEW_TESTS)
$(foreach t,$(SPILL_NEW_TESTS),$(eval $(t)_IMAGE := top_default))
spill_db_gen_PLUSARGS := +TEST=db_gen
spill_create_invalid_PLUSARGS := +TEST=create_invalid
spill_tel_parked_PLUSARGS := +TEST=tel_parked

# SEEDS 2 AND 3
# Every spill test of the engine except spill_traffic runs again with seeds 2 and 3 as
# <test>_seed2 and <test>_seed3, on the same image and with the same limits.
SPILL_SEED_TESTS := $(filter-out spill_traffic,$(SPILL_TESTS)) spill_mix spill_wb_ring \
                    spill_wb_ring_plain \
                    $(foreach m,$(SPILL_MODES),$(foreach t,$(SPILL_MODE_TESTS),$(t)_$(m)))
$(foreach s,2 3,$(foreach t,$(SPILL_SEED_TESTS),$(eval $(call RERUN_TEST,top_default,$(t),$(t)_seed$(s)))$(eval $(t)_seed$(s)_SEED := $(s))))

# Doorbells of a flow around its evict, into its install and into the failure window of its
# fetch, and a second held count around the install that ends before an evict and around a
# failure, each against the rules of "Spill" alone.
SPILL_SPEC_TESTS := spill_spec_db_evict spill_spec_db_install spill_spec_db_fail \
                    spill_spec_db_release spill_spec_db_fail_late
TESTS += $(SPILL_SPEC_TESTS)
$(foreach t,$(SPILL_SPEC_TESTS),$(eval $(t)_IMAGE := top_default))
$(foreach t,$(SPILL_SPEC_TESTS),$(eval $(t)_PLUSARGS := +TEST=$(patsubst spill_%,%,$(t))))
spill_spec_db_evict_TIMEOUT := 900
spill_spec_db_install_TIMEOUT := 900
spill_spec_db_release_TIMEOUT := 900

# A second held count of the live generation behind a late first one, with a doorbell of
# another flow of the slot waiting at the head of s_db to evict the flow once it is installed.
TESTS += spill_spec_db_second
spill_spec_db_second_IMAGE := top_default
spill_spec_db_second_PLUSARGS := +TEST=spec_db_second
spill_spec_db_second_TIMEOUT := 900

# Feedback taken at the port before a destroy or modify of its flow, and a modify, a destroy
# and a grant held on m_gnt against a slot-mate's miss, each against the order rules of
# "Spill" and "Ordering where requests meet".
SPILL_ORDER_TESTS := spill_order_ack_destroy spill_order_ack_modify spill_order_modify_evict \
                     spill_order_destroy_evict spill_order_stall_entropy
TESTS += $(SPILL_ORDER_TESTS)
$(foreach t,$(SPILL_ORDER_TESTS),$(eval $(t)_IMAGE := top_default))
$(foreach t,$(SPILL_ORDER_TESTS),$(eval $(t)_PLUSARGS := +TEST=$(patsubst spill_%,%,$(t))))
spill_order_ack_destroy_PLUSARGS += +WATCHDOG=400000
spill_order_ack_modify_PLUSARGS += +WATCHDOG=400000
spill_order_modify_evict_PLUSARGS += +WATCHDOG=2500000
spill_order_modify_evict_TIMEOUT := 900
spill_order_destroy_evict_PLUSARGS += +WATCHDOG=1500000
spill_order_destroy_evict_TIMEOUT := 900
spill_order_stall_entropy_PLUSARGS += +WATCHDOG=2500000
spill_order_stall_entropy_TIMEOUT := 900

# Pacing of one flow across evicts and installs: an install into a slot left without a node,
# against the due the record restores, and repeated evicts and fetch-backs against the rate.
SPILL_GRANT_TESTS := spill_spec_install_due spill_spec_churn
TESTS += $(SPILL_GRANT_TESTS)
$(foreach t,$(SPILL_GRANT_TESTS),$(eval $(t)_IMAGE := top_default))
spill_spec_install_due_PLUSARGS := +TEST=spec_install_due +WATCHDOG=500000
spill_spec_install_due_TIMEOUT := 900
spill_spec_churn_PLUSARGS := +TEST=spec_churn +WATCHDOG=1000000
spill_spec_churn_TIMEOUT := 900

# A miss of a flow in host memory, by a CNP and by a doorbell, on the slot of a modify whose
# completion waits behind a full completion queue, with beats of flows on chip behind it.
# Every beat must transfer while no completion is read ("Misses and parking", "Commands").
SPILL_CPL_TESTS := spill_spec_cpl_full spill_spec_cpl_full_db
TESTS += $(SPILL_CPL_TESTS)
$(foreach t,$(SPILL_CPL_TESTS),$(eval $(t)_IMAGE := top_default))
$(foreach t,$(SPILL_CPL_TESTS),$(eval $(t)_PLUSARGS := +TEST=$(patsubst spill_%,%,$(t)) +WATCHDOG=400000))

# A reset with 16 completions unread, commands carried out with their completions held inside
# and more behind them, then the same slots used again after the sweep ("Reset and
# initialization", "Commands with spill").
TESTS += spill_spec_cpl_reset
spill_spec_cpl_reset_IMAGE := top_default
spill_spec_cpl_reset_PLUSARGS := +TEST=spec_cpl_reset +WATCHDOG=1000000
spill_spec_cpl_reset_TIMEOUT := 900
