# Read after the makefile Verilator writes for a simulation, to set how its C++ is optimized.
OPT_FAST := -O1
OPT_SLOW := -O1
OPT_GLOBAL := -O1

# Verilator puts a testbench's initial block, with every task it calls, into one coroutine.
# gcc needs many minutes to optimize one of tens of thousands of lines, and the block does little
# work per clock, so a file that holds a coroutine that long is built at -O0, without the
# precompiled header, which holds -O1 code.
LONG_COROUTINE_LINES := 10000
LONG_COROUTINE_FILES := $(shell awk 'FNR == 1 { start = 0 } \
  /^VlCoroutine .*\{$$/ { start = FNR } \
  /^}/ { if (start && FNR - start > $(LONG_COROUTINE_LINES)) print FILENAME; start = 0 }' \
  $(wildcard *.cpp) | sort -u)
$(LONG_COROUTINE_FILES:.cpp=.o): private OPT_FAST := -O0
$(LONG_COROUTINE_FILES:.cpp=.o): private VK_PCH_I_FAST :=
