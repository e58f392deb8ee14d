SPILL_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/event/atr_ctx_pkg.sv \
              rtl/grant/atr_sched_pkg.sv rtl/host/atr_host_pkg.sv rtl/host/atr_spill_pkg.sv \
              rtl/host/atr_spill_scan.sv rtl/host/atr_spill_park.sv rtl/host/atr_spill_wb.sv \
              rtl/host/atr_spill_fetch.sv rtl/host/atr_spill_pick.sv rtl/host/atr_spill_ctl.sv \
              rtl/host/atr_spill_regs.sv \
              rtl/host/atr_spill_alloc.sv rtl/host/atr_spill_tables.sv \
              rtl/host/atr_spill_ev.sv rtl/host/atr_spill_db.sv rtl/host/atr_spill.sv $(COMMON_TB) \
              dv/unit/spill/tb_atr_spill.sv

# The testbench mixes 64-bit host addresses with 32-bit model values, so width warnings are
# off for it. The RTL is linted on its own with -Wall.
SPILL_FLAGS := -Wno-WIDTH

# Both tests run on one build
IMAGES += spill_unit
spill_unit_TOP := tb_atr_spill
spill_unit_SRCS := $(SPILL_SRCS)
spill_unit_FLAGS := $(SPILL_FLAGS)

TESTS += spill_cases spill_random
spill_cases_IMAGE := spill_unit
spill_cases_PLUSARGS := +test=cases
spill_cases_TIMEOUT := 900
spill_random_IMAGE := spill_unit
spill_random_PLUSARGS := +test=random
spill_random_SEED := 3
spill_random_TIMEOUT := 900

# The command check with the completion queue held full: every hold ends once its command is
# carried out, and completions then leave in push order.
TESTS += spill_cmd_hold
spill_cmd_hold_TOP := tb_atr_spill_cmd
spill_cmd_hold_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/event/atr_ctx_pkg.sv \
                       rtl/grant/atr_sched_pkg.sv rtl/host/atr_host_pkg.sv \
                       rtl/host/atr_spill_pkg.sv rtl/top/atr_spill_cmd.sv $(COMMON_TB) \
                       dv/unit/spill/tb_atr_spill_cmd.sv
