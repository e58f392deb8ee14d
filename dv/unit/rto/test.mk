RTO_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/event/atr_ctx_pkg.sv rtl/event/atr_rto.sv \
            rtl/event/atr_ctx_issue.sv \
            $(COMMON_TB) dv/unit/rto/tb_atr_rto.sv

TESTS += rto_paths8 rto_paths1
rto_paths8_TOP := tb_atr_rto
rto_paths8_SRCS := $(RTO_SRCS)
rto_paths8_FLAGS := -GFLOWS=4096 -GPATHS=8
rto_paths8_TIMEOUT := 600

rto_paths1_TOP := tb_atr_rto
rto_paths1_SRCS := $(RTO_SRCS)
rto_paths1_FLAGS := -GFLOWS=1024 -GPATHS=1
rto_paths1_SEED := 7
