[tasks]
ownership
wayback
progress
tight
publish
doorbell
failover
probe
probetight

[options]
mode bmc
ownership: depth 31
wayback: depth 32
progress: depth 43
tight: depth 34
tight: expect fail
publish: depth 32
doorbell: depth 34
failover: depth 44
probe: depth 42
probetight: depth 36
probetight: expect fail
tight: vcd_sim on
failover: vcd_sim on
probe: vcd_sim on
probetight: vcd_sim on
timeout 900
progress: timeout 2700
failover: timeout 2700
probe: timeout 2700

[engines]
abc bmc3

[script]
ownership: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G TableChecks=0 -G WheelChecks=1
wayback: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=2
progress: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=1 -G CreatesOnly=1 -G StaticPaths=1 -G WakingDoorbells=1 -G SchedAttn=0 -G GrantReady=1 -G ProgressBound=16
tight: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=1 -G CreatesOnly=1 -G StaticPaths=1 -G WakingDoorbells=1 -G SchedAttn=0 -G GrantReady=1 -G ProgressBound=9
publish: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=2 -G CreatesOnly=1 -G SchedAttn=0 -G GrantReady=1
doorbell: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=2 -G CreatesOnly=1 -G StaticPaths=1 -G SchedAttn=0 -G GrantReady=1
failover: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=1 -G CreatesOnly=1 -G WakingDoorbells=1 -G SchedAttn=0 -G GrantReady=1 -G PathHealth=1 -G MaxProbes=1 -G ProgressBound=19
probe: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=1 -G CreatesOnly=1 -G WakingDoorbells=1 -G SchedAttn=0 -G GrantReady=1 -G PathHealth=1 -G ProbeBound=12
probetight: read_slang -D FORMAL -D SYNTHESIS atr_pkg.sv atr_sram_sp.sv atr_sram_1r1w.sv atr_fifo.sv atr_mul.sv atr_ffs.sv atr_ffs_rot.sv atr_ctx_pkg.sv atr_sched_pkg.sv atr_spill_pkg.sv atr_sched_state.sv atr_sched_pace.sv atr_sched_drr.sv atr_path_choose.sv atr_sched_decide.sv atr_sched_issue.sv atr_sched_retire.sv atr_sched_record.sv atr_sched.sv atr_wheel_pkg.sv atr_wheel_walk.sv atr_wheel_free.sv atr_wheel_ready.sv atr_wheel_coarse.sv atr_wheel.sv atr_wheel_sva.sv atr_grant_sva.sv atr_grant_fv.sv --top atr_grant_fv -G UsedSlots=1 -G CreatesOnly=1 -G WakingDoorbells=1 -G SchedAttn=0 -G GrantReady=1 -G PathHealth=1 -G ProbeBound=8
prep -top atr_grant_fv
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
../rtl/common/atr_assert.svh
../rtl/pkg/atr_pkg.sv
../rtl/common/atr_sram_sp.sv
../rtl/common/atr_sram_1r1w.sv
../rtl/common/atr_fifo.sv
../rtl/common/atr_mul.sv
../rtl/common/atr_ffs.sv
../rtl/common/atr_ffs_rot.sv
../rtl/event/atr_ctx_pkg.sv
../rtl/grant/atr_sched_pkg.sv
../rtl/host/atr_spill_pkg.sv
../rtl/grant/atr_sched_state.sv
../rtl/grant/atr_sched_pace.sv
../rtl/grant/atr_sched_drr.sv
../rtl/path/atr_path_choose.sv
../rtl/grant/atr_sched_decide.sv
../rtl/grant/atr_sched_issue.sv
../rtl/grant/atr_sched_retire.sv
../rtl/grant/atr_sched_record.sv
../rtl/grant/atr_sched.sv
../rtl/grant/atr_wheel_pkg.sv
../rtl/grant/atr_wheel_walk.sv
../rtl/grant/atr_wheel_free.sv
../rtl/grant/atr_wheel_ready.sv
../rtl/grant/atr_wheel_coarse.sv
../rtl/grant/atr_wheel.sv
atr_wheel_sva.sv
atr_grant_sva.sv
atr_grant_fv.sv
