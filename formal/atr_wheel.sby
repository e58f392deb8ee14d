[tasks]
safety
progress

[options]
mode bmc
safety: depth 16
progress: depth 20
timeout 900

[engines]
abc bmc3

[script]
safety: read_slang -D FORMAL atr_pkg.sv atr_sram_1r1w.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_wheel_fv.sv --top atr_wheel_fv
progress: read_slang -D FORMAL atr_pkg.sv atr_sram_1r1w.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_wheel_fv.sv --top atr_wheel_fv -G PopEveryCycle=1 -G MaxInserts=3 -G DueReach=10 -G ProgressBound=4
prep -top atr_wheel_fv

[files]
../rtl/common/atr_assert.svh
../rtl/common/atr_sram_1r1w.sv
../rtl/pkg/atr_pkg.sv
../rtl/grant/atr_wheel_pkg.sv
../rtl/grant/atr_wheel_walk.sv
../rtl/grant/atr_wheel_free.sv
../rtl/grant/atr_wheel_ready.sv
../rtl/grant/atr_wheel_coarse.sv
../rtl/grant/atr_wheel.sv
atr_wheel_sva.sv
atr_wheel_fv.sv
