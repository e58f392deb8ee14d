TESTS += model_selftest
model_selftest_TOP := tb_atr_model
model_selftest_SRCS := rtl/pkg/atr_pkg.sv dv/unit/common/atr_tb_pkg.sv dv/model/atr_model_pkg.sv \
                       dv/model/tb_atr_model.sv
