CTX_RTL := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/event/atr_ctx_pkg.sv rtl/grant/atr_sched_pkg.sv \
           rtl/host/atr_spill_pkg.sv rtl/event/atr_ctx_wb.sv rtl/event/atr_ctx_read.sv rtl/event/atr_ctx_band.sv \
           rtl/event/atr_ctx_ingress.sv rtl/event/atr_ctx_issue.sv rtl/event/atr_ctx_track.sv \
           rtl/event/atr_sanitize.sv rtl/path/atr_path_health.sv rtl/path/atr_path_score.sv \
           rtl/event/atr_ctx_modify.sv rtl/event/atr_ctx_timer.sv rtl/event/atr_ctx_publish.sv rtl/event/atr_ctx_spill.sv \
           rtl/event/atr_ctx.sv
CTX_CCU := rtl/event/atr_rtt.sv rtl/event/atr_ccu_match.sv rtl/event/atr_ccu_gap.sv rtl/event/atr_ccu_delay.sv rtl/event/atr_ccu.sv \
           formal/atr_ccu_sva.sv formal/atr_ccu_bind.sv formal/atr_ctx_sva.sv formal/atr_ctx_bind.sv
CTX_TB := dv/unit/common/atr_tb_pkg.sv dv/model/atr_model_pkg.sv dv/unit/ctx/tb_atr_ctx.sv

TESTS += ctx_paths8 ctx_paths1 ctx_standin
ctx_paths8_TOP := tb_atr_ctx
ctx_paths8_SRCS := $(CTX_RTL) $(CTX_CCU) $(CTX_TB)
ctx_paths8_FLAGS := -GFLOWS=128 -GSPACE=8 -GPATHS=8
ctx_paths1_TOP := tb_atr_ctx
ctx_paths1_SRCS := $(CTX_RTL) $(CTX_CCU) $(CTX_TB)
ctx_paths1_FLAGS := -GFLOWS=128 -GSPACE=12 -GPATHS=1
ctx_paths1_SEED := 3

# The counting stand-in changes the window and gap on every op, so a lost or doubled update of
# a rate-path field shows even where the control law would leave the value unchanged. Its bench
# predates the width rules of the build and keeps its waivers.
ctx_standin_TOP := tb_atr_ctx_standin
ctx_standin_SRCS := $(CTX_RTL) rtl/event/atr_rtt.sv dv/unit/common/atr_tb_pkg.sv \
                    dv/model/atr_model_pkg.sv dv/unit/ctx/ctx_tb_pkg.sv \
                    dv/unit/ctx/ctx_ccu_standin.sv dv/unit/ctx/tb_atr_ctx_standin.sv
ctx_standin_FLAGS := -GFLOWS=128 -GSPACE=8 -GPATHS=8 -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

# The spill build sends every beat through the ingress split and a stand-in of the spill unit,
# and adds evict, install, replay and reject cases.
TESTS += ctx_spill
ctx_spill_TOP := tb_atr_ctx
ctx_spill_SRCS := $(CTX_RTL) $(CTX_CCU) $(CTX_TB)
ctx_spill_FLAGS := -GFLOWS=128 -GSPACE=8 -GPATHS=8 -GSPILL=1
