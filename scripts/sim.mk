# Read after the makefile Verilator writes for a simulation, to set how its C++ is optimized.
# The slow files hold code that runs once, at construction and the first evaluation.
OPT_FAST := -O1
OPT_SLOW := -O0
OPT_GLOBAL := -O1

# Verilator puts a testbench's initial block, with every task it calls inlined, into a few long
# functions, coroutines or plain ones. gcc needs minutes to optimize each of them at -O1 (134 s
# against 14 s at -O0 for one of 25,000 lines), and the block does little work per clock.
# scripts/arrange_model.py has moved each of them to a file of its own, named *__InitialN.cpp,
# and these are built at -O0, without the precompiled header, which holds -O1 code. The rest of
# the file they came from, which holds the assertion sampling run every clock, stays at -O1.
LONG_INITIAL_FILES := $(wildcard *__Initial[0-9]*.cpp)
$(LONG_INITIAL_FILES:.cpp=.o): private OPT_FAST := -O0
$(LONG_INITIAL_FILES:.cpp=.o): private VK_PCH_I_FAST :=

# Verilator runtime objects, shared between builds through scripts/runtime_cache.sh
$(VK_GLOBAL_OBJS): OBJCACHE := $(dir $(lastword $(MAKEFILE_LIST)))runtime_cache.sh
