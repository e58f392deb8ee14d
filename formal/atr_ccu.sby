[tasks]
bounds

[options]
mode prove
depth 16
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL atr_pkg.sv atr_recip_table_pkg.sv atr_mul.sv atr_recip.sv atr_ccu_match.sv atr_ccu_gap.sv atr_ccu_delay.sv atr_ccu.sv atr_ccu_sva.sv atr_ccu_fv.sv --top atr_ccu_fv
prep -top atr_ccu_fv

[files]
../rtl/common/atr_assert.svh
../rtl/pkg/atr_pkg.sv
../rtl/common/atr_recip_table_pkg.sv
../rtl/common/atr_mul.sv
../rtl/common/atr_recip.sv
../rtl/event/atr_ccu_match.sv
../rtl/event/atr_ccu_gap.sv
../rtl/event/atr_ccu_delay.sv
../rtl/event/atr_ccu.sv
atr_ccu_sva.sv
atr_ccu_fv.sv
