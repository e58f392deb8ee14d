DB_SRCS := rtl/pkg/atr_pkg.sv -f rtl/atr_common.f rtl/grant/atr_sched_pkg.sv rtl/grant/atr_db.sv \
           dv/unit/common/atr_tb_pkg.sv dv/unit/db/tb_atr_db.sv

# Flows 64 in a 128-ID space puts two IDs on every slot. The second build has one ID per slot.
TESTS += db_alias db_direct
db_alias_TOP := tb_atr_db
db_alias_SRCS := $(DB_SRCS)
db_alias_FLAGS := -Wno-WIDTH -GFlows=64 -GFlowSpaceLog2=7
db_direct_TOP := tb_atr_db
db_direct_SRCS := $(DB_SRCS)
db_direct_FLAGS := -Wno-WIDTH -GFlows=256 -GFlowSpaceLog2=8 -GRandomCycles=20000
db_direct_SEED := 5
