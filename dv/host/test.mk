# The host area of the top-level harness. WATCHDOG is in cycles, TIMEOUT in seconds.
HOST_MIN_TESTS := host_idle
HOST_DEFAULT_TESTS := host_order host_sample host_stall host_error host_coal_count host_coal_timer \
                      host_coal_min host_reset host_paths
TESTS += $(HOST_MIN_TESTS) $(HOST_DEFAULT_TESTS)
$(foreach t,$(HOST_MIN_TESTS),$(eval $(t)_IMAGE := top_min))
$(foreach t,$(HOST_DEFAULT_TESTS),$(eval $(t)_IMAGE := top_default))

host_idle_PLUSARGS := +TEST=idle
host_order_PLUSARGS := +TEST=order
host_order_TIMEOUT := 900
host_sample_PLUSARGS := +TEST=sample
host_sample_TIMEOUT := 900
host_stall_PLUSARGS := +TEST=stall
host_stall_TIMEOUT := 1800
host_error_PLUSARGS := +TEST=error
host_error_TIMEOUT := 900
host_coal_count_PLUSARGS := +TEST=coal +COAL=count
host_coal_count_TIMEOUT := 900
host_coal_timer_PLUSARGS := +TEST=coal +COAL=timer
host_coal_timer_TIMEOUT := 900
host_coal_min_PLUSARGS := +TEST=coal +COAL=min
host_coal_min_TIMEOUT := 900
host_reset_PLUSARGS := +TEST=reset
host_reset_TIMEOUT := 900
host_paths_PLUSARGS := +TEST=paths
host_paths_TIMEOUT := 1800

# The host memory and ring models against a scripted master, without the engine.
TESTS += host_selftest
host_selftest_TOP := tb_host_selftest
host_selftest_SRCS := rtl/pkg/atr_pkg.sv dv/unit/common/atr_tb_pkg.sv dv/model/atr_model_pkg.sv \
                      dv/top/atr_top_if.sv dv/top/atr_top_tb_pkg.sv dv/host/atr_host_tb_pkg.sv \
                      dv/host/tb_host_selftest.sv
host_selftest_FLAGS := -Wno-WIDTH

# The ring tests against the other behaviours of the host memory slave (+HOST=, see
# atr_host_tb_pkg). Reordering across IDs needs a second write source, so it runs in the spill
# tests only.
HOST_MODES := aw_after_w w_first fast slow
HOST_MODE_TESTS := host_stall host_error host_order
$(foreach m,$(HOST_MODES),$(foreach t,$(HOST_MODE_TESTS),$(eval $(call RERUN_TEST,top_default,$(t),$(t)_$(m)))$(eval $(t)_$(m)_PLUSARGS += +HOST=$(m))))
