WHEEL_SRCS := +incdir+rtl/common rtl/pkg/atr_pkg.sv rtl/common/atr_sram_1r1w.sv \
              rtl/grant/atr_wheel_pkg.sv rtl/grant/atr_wheel_walk.sv rtl/grant/atr_wheel_free.sv \
              rtl/grant/atr_wheel_ready.sv rtl/grant/atr_wheel_coarse.sv rtl/grant/atr_wheel.sv \
              dv/unit/common/atr_tb_pkg.sv dv/unit/wheel/tb_atr_wheel.sv \
              formal/atr_wheel_sva.sv formal/atr_wheel_bind.sv
WHEEL_SMALL := -GFlows=16 -GFineSlots=8 -GCoarseSlots=8

TESTS += wheel_directed wheel_full wheel_random wheel_random_wrap
TESTS += wheel_small_directed wheel_small_full wheel_small_random

# One build for each size, 4,096 and 16 flows
IMAGES += wheel_4k wheel_16
wheel_4k_TOP := tb_atr_wheel
wheel_4k_SRCS := $(WHEEL_SRCS)
wheel_16_TOP := tb_atr_wheel
wheel_16_SRCS := $(WHEEL_SRCS)
wheel_16_FLAGS := $(WHEEL_SMALL)

wheel_directed_IMAGE := wheel_4k
wheel_directed_PLUSARGS := +test=directed

wheel_full_IMAGE := wheel_4k
wheel_full_PLUSARGS := +test=full

wheel_random_IMAGE := wheel_4k
wheel_random_PLUSARGS := +test=random +rounds=40

wheel_random_wrap_IMAGE := wheel_4k
wheel_random_wrap_PLUSARGS := +test=random +rounds=30 +start=fff00000
wheel_random_wrap_SEED := 3

wheel_small_directed_IMAGE := wheel_16
wheel_small_directed_PLUSARGS := +test=directed

wheel_small_full_IMAGE := wheel_16
wheel_small_full_PLUSARGS := +test=full +start=ffffff00
wheel_small_full_SEED := 4

wheel_small_random_IMAGE := wheel_16
wheel_small_random_PLUSARGS := +test=random +rounds=200
wheel_small_random_SEED := 2

wheel_directed_TIMEOUT := 900
wheel_random_TIMEOUT := 900
wheel_random_wrap_TIMEOUT := 900

# Progress rounds under the assumptions of the progress proof, with its bound of 4 (16 flows)
IMAGES += wheel_16_progress
wheel_16_progress_TOP := tb_atr_wheel
wheel_16_progress_SRCS := $(WHEEL_SRCS)
wheel_16_progress_FLAGS := $(WHEEL_SMALL) +define+ATR_WHEEL_PROGRESS=4
TESTS += wheel_small_progress
wheel_small_progress_IMAGE := wheel_16_progress
wheel_small_progress_PLUSARGS := +test=progress +rounds=2000
