+incdir+rtl/common
rtl/pkg/atr_pkg.sv
rtl/common/atr_recip_table_pkg.sv
rtl/common/atr_sram_sp.sv
rtl/common/atr_sram_1r1w.sv
rtl/common/atr_fifo.sv
rtl/common/atr_skid.sv
rtl/common/atr_rr_arb.sv
rtl/common/atr_mul.sv
rtl/common/atr_recip.sv
rtl/common/atr_rst_sync.sv
rtl/common/atr_ffs.sv
rtl/common/atr_ffs_rot.sv
rtl/csr/atr_csr_profiles.sv
rtl/csr/atr_csr.sv
rtl/event/atr_ctx_pkg.sv
rtl/grant/atr_sched_pkg.sv
rtl/host/atr_spill_pkg.sv
rtl/event/atr_sanitize.sv
rtl/event/atr_rtt.sv
rtl/event/atr_ccu_match.sv
rtl/event/atr_ccu_gap.sv
rtl/event/atr_ccu_delay.sv
rtl/event/atr_ccu.sv
rtl/event/atr_ctx_ingress.sv
rtl/event/atr_ctx_issue.sv
rtl/event/atr_ctx_track.sv
rtl/event/atr_ctx_modify.sv
rtl/event/atr_ctx_timer.sv
rtl/event/atr_ctx_publish.sv
rtl/event/atr_ctx_wb.sv
rtl/event/atr_ctx_read.sv
rtl/event/atr_ctx_band.sv
rtl/event/atr_ctx_spill.sv
rtl/event/atr_ctx.sv
rtl/event/atr_rto.sv
rtl/grant/atr_db.sv
rtl/grant/atr_wheel_pkg.sv
rtl/grant/atr_wheel_walk.sv
rtl/grant/atr_wheel_free.sv
rtl/grant/atr_wheel_ready.sv
rtl/grant/atr_wheel_coarse.sv
rtl/grant/atr_wheel.sv
rtl/grant/atr_sched_drr.sv
rtl/grant/atr_sched_pace.sv
rtl/grant/atr_sched_state.sv
rtl/grant/atr_sched_decide.sv
rtl/grant/atr_sched_issue.sv
rtl/grant/atr_sched_retire.sv
rtl/grant/atr_sched_record.sv
rtl/grant/atr_sched.sv
rtl/host/atr_host_pkg.sv
rtl/host/atr_hmem.sv
rtl/host/atr_evt_intake.sv
rtl/host/atr_evt.sv
rtl/top/atr_top.sv
