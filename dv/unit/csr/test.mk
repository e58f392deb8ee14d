CSR_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/csr/atr_csr_profiles.sv rtl/csr/atr_csr.sv \
            rtl/host/atr_host_pkg.sv rtl/host/atr_evt_intake.sv rtl/host/atr_evt.sv \
            dv/unit/common/atr_tb_pkg.sv dv/unit/csr/atr_regs_dpi.c dv/unit/csr/tb_atr_csr.sv
# The testbench compares package constants of 16 bits with 32-bit header values, so width
# warnings are off for it. The RTL is linted on its own with -Wall.
CSR_FLAGS := -CFLAGS -I$(CURDIR)/include -Wno-WIDTH

TESTS += csr_min csr_default
csr_min_TOP := tb_atr_csr
csr_min_SRCS := $(CSR_SRCS)
csr_min_FLAGS := $(CSR_FLAGS)
csr_default_TOP := tb_atr_csr
csr_default_SRCS := $(CSR_SRCS)
csr_default_FLAGS := $(CSR_FLAGS) -GPaths=8 -GFlowSpaceLog2=16 -GSpillEn=1 -GPathEn=1 -GTelEn=1
csr_default_SEED := 3
