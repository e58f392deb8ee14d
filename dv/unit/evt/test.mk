EVT_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/csr/atr_csr_profiles.sv rtl/csr/atr_csr.sv \
            rtl/host/atr_host_pkg.sv rtl/host/atr_hmem.sv rtl/host/atr_evt_intake.sv \
            rtl/host/atr_evt.sv $(COMMON_TB) dv/unit/evt/tb_atr_evt.sv

# The testbench mixes 64-bit host addresses and times with 32-bit register values, so width
# warnings are off for it. The RTL is linted on its own with -Wall.
EVT_FLAGS := -Wno-WIDTH

# The small build has 64 flow slots, so many flows share a sticky flag.
TESTS += evt_small evt_full
evt_small_TOP := tb_atr_evt
evt_small_SRCS := $(EVT_SRCS)
evt_small_FLAGS := $(EVT_FLAGS) -GFlows=64
evt_full_TOP := tb_atr_evt
evt_full_SRCS := $(EVT_SRCS)
evt_full_FLAGS := $(EVT_FLAGS) -GFlows=4096
evt_full_SEED := 5
evt_small_TIMEOUT := 900
evt_full_TIMEOUT := 900

TESTS += tel
tel_TOP := tb_atr_tel
tel_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/host/atr_host_pkg.sv rtl/host/atr_tel.sv \
            $(COMMON_TB) dv/unit/evt/tb_atr_tel.sv
tel_FLAGS := $(EVT_FLAGS)

# The same test with the histograms on the macro models of a layout build.
TESTS += tel_macros
tel_macros_TOP := tb_atr_tel
tel_macros_SRCS := $(tel_SRCS) $(wildcard dv/unit/common/macros/*.sv)
tel_macros_FLAGS := $(EVT_FLAGS) +define+ATR_SRAM_MACROS
tel_macros_SEED := 3

# The host master alone against slaves of several handshake orders and latencies.
IMAGES += hmem
hmem_TOP := tb_atr_hmem
hmem_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/host/atr_host_pkg.sv rtl/host/atr_hmem.sv \
             $(COMMON_TB) dv/unit/evt/tb_atr_hmem.sv
hmem_FLAGS := $(EVT_FLAGS)

TESTS += hmem_aw_after_w hmem_w_first hmem_slow hmem_fast hmem_random
hmem_aw_after_w_IMAGE := hmem
hmem_aw_after_w_PLUSARGS := +MODE=aw_after_w
hmem_w_first_IMAGE := hmem
hmem_w_first_PLUSARGS := +MODE=w_first
hmem_slow_IMAGE := hmem
hmem_slow_PLUSARGS := +MODE=slow
hmem_fast_IMAGE := hmem
hmem_fast_PLUSARGS := +MODE=fast
hmem_random_IMAGE := hmem
hmem_random_PLUSARGS := +MODE=random
hmem_random_SEED := 3
