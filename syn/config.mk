# BLOCK SELECTION
# SYN_BLOCK is the top module, read from the file lists SYN_FLIST and the extra sources
# SYN_FILES. SYN_PARAMS holds its parameter overrides as NAME=VALUE words.
SYN_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)
SYN_BLOCK ?= atr_top
SYN_BUILD ?= min
SYN_FLIST ?= rtl/atr_$(SYN_BUILD).f
SYN_FILES ?=
SYN_PARAMS ?=

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_BLOCK)
export DESIGN_NICKNAME = $(SYN_BLOCK)

export VERILOG_FILES := $(shell $(SYN_ROOT)/syn/flist.sh -f $(SYN_ROOT) $(SYN_FLIST)) \
                        $(addprefix $(SYN_ROOT)/,$(SYN_FILES))
export VERILOG_INCLUDE_DIRS := $(shell $(SYN_ROOT)/syn/flist.sh -i $(SYN_ROOT) $(SYN_FLIST))
export VERILOG_DEFINES = -DATR_SRAM_MACROS
export VERILOG_TOP_PARAMS = $(subst =, ,$(SYN_PARAMS))
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc

# A unit built alone takes the port budgets of syn/ports/<block>.sdc when that file exists.
# SYN_THROUGH names ports whose worst paths the timing report adds.
export SYN_PORT_SDC = $(wildcard $(SYN_ROOT)/syn/ports/$(SYN_BLOCK).sdc)
export SYN_THROUGH ?=

# SYNTHESIS
# Arrays over SYNTH_MEMORY_MAX_BITS stop synthesis instead of being shrunk to one row, so a
# RAM that missed its macro cannot pass as a small block.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MOCK_LARGE_MEMORIES = 0
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE :=
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/syn/rom_map.tcl
export TMPDIR = /tmp

# MACROS
# These are the shapes atr_sram_sp places when ATR_SRAM_MACROS is defined. The fakeram
# models have one Liberty view, used at both corners.
SYN_MACROS = 64x21 64x25 64x28 64x256 128x64 256x32 256x34 256x256 2048x39
SYN_REGFILES = 32x46 64x64 128x64
export ADDITIONAL_LEFS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lef/fakeram7_$(m).lef) \
  $(foreach m,$(SYN_REGFILES),$(PLATFORM_DIR)/lef/fakeregfile_$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/fakeram7_$(m).lib) \
  $(foreach m,$(SYN_REGFILES),$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export NUM_CORES ?= 4
