# Read after the makefile Verilator writes for a simulation, to set how its C++ is optimized.
# The slow files hold code that runs once, at construction and the first evaluation.
OPT_FAST := -O1
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# Verilator puts a testbench's initial block, with every task it calls inlined, into a few long
# functions, coroutines or plain ones. gcc needs minutes to optimize each of them at -O1 (134 s
# against 14 s at -O0 for one of 25,000 lines), and the block does little work per clock, so a
# file that holds one longer than LONG_INITIAL_LINES is built at -O0, without the precompiled
# header, which holds -O1 code.
LONG_INITIAL_LINES := 5000
LONG_INITIAL_FILES := $(shell awk 'FNR == 1 { start = 0 } \
  /^(VlCoroutine|void) [A-Za-z0-9_]*___eval_initial__.*\{$$/ { start = FNR } \
  /^}/ { if (start && FNR - start > $(LONG_INITIAL_LINES)) print FILENAME; start = 0 }' \
  $(wildcard *.cpp) | sort -u)
$(LONG_INITIAL_FILES:.cpp=.o): private OPT_FAST := -O0
$(LONG_INITIAL_FILES:.cpp=.o): private VK_PCH_I_FAST :=

# Verilator runtime objects, shared between builds through scripts/runtime_cache.sh
$(VK_GLOBAL_OBJS): OBJCACHE := $(dir $(lastword $(MAKEFILE_LIST)))runtime_cache.sh
