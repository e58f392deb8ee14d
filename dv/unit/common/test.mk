TESTS += common_fifo common_fifo_odd
common_fifo_TOP := tb_atr_fifo
common_fifo_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_fifo.sv
common_fifo_FLAGS := -GDEPTH=4
common_fifo_odd_TOP := tb_atr_fifo
common_fifo_odd_SRCS := $(common_fifo_SRCS)
common_fifo_odd_FLAGS := -GDEPTH=5
common_fifo_odd_SEED := 7

TESTS += common_skid common_rr_arb
common_skid_TOP := tb_atr_skid
common_skid_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_skid.sv
common_rr_arb_TOP := tb_atr_rr_arb
common_rr_arb_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_rr_arb.sv

TESTS += common_mul common_recip
common_mul_TOP := tb_atr_mul
common_mul_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_mul.sv
common_recip_TOP := tb_atr_recip
common_recip_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_recip.sv

TESTS += common_sram common_rst_sync
common_sram_TOP := tb_atr_sram
common_sram_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_sram.sv
common_rst_sync_TOP := tb_atr_rst_sync
common_rst_sync_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_rst_sync.sv

TESTS += common_ffs_rot common_ffs_rot_small
common_ffs_rot_TOP := tb_atr_ffs_rot
common_ffs_rot_SRCS := -f rtl/atr_common.f $(COMMON_TB) dv/unit/common/tb_atr_ffs_rot.sv
common_ffs_rot_FLAGS := -GWIDTH=4096
common_ffs_rot_small_TOP := tb_atr_ffs_rot
common_ffs_rot_small_SRCS := $(common_ffs_rot_SRCS)
common_ffs_rot_small_FLAGS := -GWIDTH=200
common_ffs_rot_small_SEED := 3

TESTS += common_sram_tiled
common_sram_tiled_TOP := tb_atr_sram_tiled
common_sram_tiled_SRCS := -f rtl/atr_common.f $(COMMON_TB) \
  $(wildcard dv/unit/common/macros/*.sv) dv/unit/common/tb_atr_sram_tiled_shape.sv \
  dv/unit/common/tb_atr_sram_tiled.sv
common_sram_tiled_FLAGS := +define+ATR_SRAM_MACROS
common_sram_tiled_SEED := 5
