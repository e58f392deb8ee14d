+incdir+rtl/common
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
