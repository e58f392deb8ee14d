-f rtl/atr_min.f
rtl/path/atr_path_health.sv
rtl/path/atr_path_score.sv
rtl/path/atr_path_choose.sv
rtl/host/atr_tel.sv
rtl/host/atr_spill_scan.sv
rtl/host/atr_spill_park.sv
rtl/host/atr_spill_wb.sv
rtl/host/atr_spill_fetch.sv
rtl/host/atr_spill_pick.sv
rtl/host/atr_spill_ctl.sv
rtl/host/atr_spill_regs.sv
rtl/host/atr_spill_alloc.sv
rtl/host/atr_spill_tables.sv
rtl/host/atr_spill_ev.sv
rtl/host/atr_spill_db.sv
rtl/host/atr_spill.sv
rtl/top/atr_spill_cmd.sv
rtl/top/atr_spill_merge.sv
