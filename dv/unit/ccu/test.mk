CCU_SRCS := -f rtl/atr_common.f rtl/pkg/atr_pkg.sv dv/model/atr_model_pkg.sv $(COMMON_TB)

TESTS += ccu_rtt ccu_ops ccu_fwd ccu_fwd_p1 ccu_fwd_p3
ccu_rtt_TOP := tb_atr_rtt
ccu_rtt_SRCS := $(CCU_SRCS) rtl/event/atr_rtt.sv dv/unit/ccu/tb_atr_rtt.sv

ccu_ops_TOP := tb_atr_ccu
ccu_ops_SRCS := $(CCU_SRCS) rtl/event/atr_ccu_match.sv rtl/event/atr_ccu_gap.sv rtl/event/atr_ccu_delay.sv rtl/event/atr_ccu.sv dv/unit/ccu/tb_atr_ccu.sv \
                formal/atr_ccu_sva.sv formal/atr_ccu_bind.sv
ccu_ops_FLAGS := -GPATHS=8 -GMODE=0
ccu_ops_SEED := 3

ccu_fwd_TOP := tb_atr_ccu
ccu_fwd_SRCS := $(ccu_ops_SRCS)
ccu_fwd_FLAGS := -GPATHS=8 -GMODE=1
ccu_fwd_SEED := 5

ccu_fwd_p1_TOP := tb_atr_ccu
ccu_fwd_p1_SRCS := $(ccu_ops_SRCS)
ccu_fwd_p1_FLAGS := -GPATHS=1 -GMODE=1
ccu_fwd_p1_SEED := 11

ccu_fwd_p3_TOP := tb_atr_ccu
ccu_fwd_p3_SRCS := $(ccu_ops_SRCS)
ccu_fwd_p3_FLAGS := -GPATHS=3 -GMODE=1
ccu_fwd_p3_SEED := 13

TESTS += ccu_rate
ccu_rate_TOP := tb_atr_ccu
ccu_rate_SRCS := $(ccu_ops_SRCS)
ccu_rate_FLAGS := -GPATHS=8 -GMODE=2
ccu_rate_SEED := 17
ccu_rate_PLUSARGS = +rate_file=$(BUILD_DIR)/ccu_rate/rate_vectors.txt
