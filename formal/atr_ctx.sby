[tasks]
reject
inflight

[options]
mode prove
depth 2
timeout 600

[engines]
reject: abc pdr
inflight: abc pdr

[script]
reject: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_fifo.sv atr_ctx_pkg.sv atr_sanitize.sv atr_rtt.sv atr_path_health.sv atr_path_score.sv atr_ctx_modify.sv atr_ctx_publish.sv atr_ctx_sva.sv atr_ctx_bind.sv atr_ctx_fv.sv --top atr_ctx_fv -G Forward=0
inflight: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_fifo.sv atr_ctx_pkg.sv atr_sanitize.sv atr_rtt.sv atr_path_health.sv atr_path_score.sv atr_ctx_modify.sv atr_ctx_publish.sv atr_ctx_sva.sv atr_ctx_bind.sv atr_ctx_fv.sv --top atr_ctx_fv -G PathEn=1
prep -top atr_ctx_fv

[files]
../rtl/common/atr_assert.svh
../rtl/pkg/atr_pkg.sv
../rtl/common/atr_fifo.sv
../rtl/event/atr_ctx_pkg.sv
../rtl/event/atr_sanitize.sv
../rtl/event/atr_rtt.sv
../rtl/path/atr_path_health.sv
../rtl/path/atr_path_score.sv
../rtl/event/atr_ctx_modify.sv
../rtl/event/atr_ctx_publish.sv
atr_ctx_sva.sv
atr_ctx_bind.sv
atr_ctx_fv.sv
