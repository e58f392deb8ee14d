SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

# BUILDS
# Every build B has the file list rtl/atr_$(B).f with top $(TOP), and PARAMS_$(B) holds its
# parameter overrides as NAME=VALUE words. Until the top exists the list is empty and the
# common blocks are checked on their own.
BUILDS := min default
TOP := atr_top
PARAMS_min :=
PARAMS_default := Paths=8 FlowSpaceLog2=16 SpillEn=1 PathEn=1 TelEn=1

# Units of a build's file list that its top does not instantiate yet. Lint and elaboration
# take each as a top of its own, with its default parameters.
UNWIRED_min :=
UNWIRED_default :=

COMMON_F := rtl/atr_common.f
COMMON_TOPS := atr_sram_sp atr_sram_1r1w atr_fifo atr_skid atr_rr_arb atr_mul atr_recip \
               atr_rst_sync atr_ffs_rot

# LINT WAIVERS
# SYNCASYNCNET: the assertion macros disable on rst_ni inside clocked properties, which
#   Verilator counts as a synchronous use of the asynchronous reset.
# MULTITOP: the common file list has no top of its own, so each block is a top there.
# useless-cast: width casts that keep a block general are same-type casts at some parameter
#   values.
# UNUSEDPARAM (builds only): atr_pkg holds the constants of every build and of the host-side
#   formats, so each build leaves some of them unused.
VERILATOR_LINT := --lint-only -Wall -Wno-SYNCASYNCNET
SLANG_LINT := -Wextra -Wconversion -Wno-useless-cast -Werror

# SIMULATION
# Every test is built with assertions on and run from random initial state with a fixed seed.
# scripts/verilate.sh compiles the C++ and scripts/sim.mk sets its optimization.
VERILATOR_SIM := --cc --exe --main --assert --timing --x-assign unique --x-initial unique \
                 --timescale 1ns/100ps --output-split 10000 -Wno-SYNCASYNCNET +incdir+dv/model

# COVERAGE=1 instruments the builds for line and branch coverage and for cover points, and is
# set by a coverage goal (see COVERAGE below). BUILD_DIR moves the builds and results of tests
# out of build. The cover points of the test plan are bound into the top level from dv/cover,
# so they join every build whose sources name a build's file list.
BUILD_DIR ?= build
export BUILD_DIR
COVER_SRCS :=
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
COVERAGE := 1
endif
# The line points split the always blocks of the spill unit's allocation handshake, and
# Verilator then sees a combinational loop there (UNOPTFLAT) that the plain builds and
# elaboration do not have, so the warning is off in instrumented builds only.
ifeq ($(COVERAGE),1)
VERILATOR_SIM += --coverage-line --coverage-user -Wno-UNOPTFLAT
COVER_SRCS = $(if $(filter rtl/atr_min.f rtl/atr_default.f,$(1)),dv/cover/atr_top_cover.sv)
export COVERAGE
endif

# The Verilator runtime objects of each set of flags compile once, into RUNTIME_CACHE.
export RUNTIME_CACHE ?= $(CURDIR)/build/runtime

# With ccache on the path, every other C++ compile goes through one cache under build/, so the
# files a mutant leaves unchanged compile once. The sloppiness lets it cache the precompiled
# headers and the headers Verilator has just written.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint lint-common test elab elab-common mutants model coverage coverage-report clean

# CI sets CI_START, and each of its targets then reports when it finished
FINISHED = $(if $(CI_START),@echo "$@ finished $$(($$(date +%s) - $(CI_START))) s into the run")

all: lint test elab

# LINT
lint: lint-common $(BUILDS:%=lint-%)
	$(FINISHED)

lint-common:
	$(VERILATOR) $(VERILATOR_LINT) -Wno-MULTITOP -f $(COMMON_F)
	$(SLANG) $(SLANG_LINT) -q -f $(COMMON_F)

lint-%:
	$(VERILATOR) $(VERILATOR_LINT) -Wno-UNUSEDPARAM -f rtl/atr_$*.f --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*))
	$(SLANG) $(SLANG_LINT) -q -f rtl/atr_$*.f --top $(TOP) $(addprefix --top ,$(UNWIRED_$*)) \
	  $(addprefix -G ,$(PARAMS_$*))
	$(foreach u,$(UNWIRED_$*),$(VERILATOR) $(VERILATOR_LINT) -Wno-UNUSEDPARAM -f rtl/atr_$*.f \
	  --top-module $(u) &&) true

# TESTS
# Each dv/<area>/test.mk or dv/<area>/<unit>/test.mk adds its tests to TESTS and sets, per
# test T, T_TOP and T_SRCS, and optionally T_FLAGS (Verilator), T_PLUSARGS, T_SEED (default 1)
# and T_TIMEOUT (seconds, default 300). COMMON_TB is the shared check and report package.
# Tests that differ only in run-time arguments can share one build: IMAGES lists the shared
# builds, each image I sets I_TOP, I_SRCS and I_FLAGS, and a test names its image in T_IMAGE.
# An image that holds several test areas lists them in I_AREAS, and each of its tests runs with
# +AREA= set to T_AREA, or else to the first word of its name (top_regs runs in area top).
# $(call RERUN_TESTS,I,FROM,TO,LIST) reruns the tests of LIST, all named FROM_*, on image I as
# TO_*, with the same plusargs, seeds, time limits and areas.
TESTS :=
IMAGES :=
COMMON_TB := dv/unit/common/atr_tb_pkg.sv

define RERUN_TEST
TESTS += $(3)
$(3)_IMAGE := $(1)
$(3)_AREA = $$(call test_area,$(2))
$(3)_PLUSARGS = $$($(2)_PLUSARGS)
$(3)_SEED = $$($(2)_SEED)
$(3)_TIMEOUT = $$($(2)_TIMEOUT)
endef
RERUN_TESTS = $(foreach t,$(4),$(eval $(call RERUN_TEST,$(1),$(t),$(patsubst $(2)_%,$(3)_%,$(t)))))

include $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk))

# Tests start in the order of their time limits, longest first, so that a long run does not
# start last. A test on an image waits for it, which then starts with the first of its tests.
TEST_ORDER := $(shell printf '%s\n' $(foreach t,$(TESTS),$(or $($(t)_TIMEOUT),300):$(t)) | \
                sort -s -t: -k1,1nr | cut -d: -f2)

define IMAGE_RULES
.PHONY: image-$(1)
image-$(1):
	@scripts/build_image.sh $(1) $$($(1)_TOP) -- $(VERILATOR_SIM) $$($(1)_FLAGS) $$($(1)_SRCS) \
	  $$(call COVER_SRCS,$$($(1)_SRCS))
endef
$(foreach i,$(IMAGES),$(eval $(call IMAGE_RULES,$(i))))

test_area = $(or $($(1)_AREA),$(firstword $(subst _, ,$(1))))
area_arg = $(if $($($(1)_IMAGE)_AREAS),$(if $(filter $(call test_area,$(1)),$($($(1)_IMAGE)_AREAS)),\
             +AREA=$(call test_area,$(1)),$(error $(1): image $($(1)_IMAGE) has no area $(call test_area,$(1)))))

define TEST_RULES
.PHONY: $(1)
$(1): $(if $($(1)_IMAGE),image-$($(1)_IMAGE))
	@scripts/run_test.sh $(1) $$(or $$($(1)_TOP),$$($$($(1)_IMAGE)_TOP)) $$(or $$($(1)_SEED),1) \
	  $$(or $$($(1)_TIMEOUT),300) '$$($(1)_PLUSARGS) $$(call area_arg,$(1))' '$$($(1)_IMAGE)' -- \
	  $(VERILATOR_SIM) $$($(1)_FLAGS) $$($(1)_SRCS) $$(call COVER_SRCS,$$($(1)_SRCS))
endef
$(foreach t,$(TESTS),$(eval $(call TEST_RULES,$(t))))

test: $(TEST_ORDER)
	@scripts/test_summary.sh $(TESTS)
	$(FINISHED)

# ELABORATION
elab: elab-common $(BUILDS:%=elab-%)
	$(FINISHED)

elab-common: $(COMMON_TOPS:%=build/elab/%.log)

build/elab/%.log: FORCE
	@scripts/elab.sh $* $(COMMON_F) $@

elab-%: FORCE
	@scripts/elab.sh $(TOP) rtl/atr_$*.f build/elab/$*.log $(PARAMS_$*)
	@$(foreach u,$(UNWIRED_$*),scripts/elab.sh $(u) rtl/atr_$*.f build/elab/$*_$(u).log &&) true

# COVERAGE
# A make with coverage among its goals builds every test instrumented, and coverage reads the
# results of those same runs, so `make test coverage` runs each test once for its verdict and
# its coverage. Instrumentation costs little against running the suite twice (see "Coverage" in
# doc/verification.rst). Each build is reported over its own top-level tests (those of its
# images) and every unit test, by unit, against the exclusions of dv/coverage_exclusions.tsv.
# The cover points are judged once, over the tests of both builds. COVER_TESTS picks a subset,
# which leaves units without points. The mutant copies are built without instrumentation.
TOP_IMAGES_min := top_min
TOP_IMAGES_default := top_default
TOP_LEVEL_TESTS = $(foreach t,$(TESTS),$(if $(filter $(TOP_IMAGES_$(1)),$($(t)_IMAGE)),$(t)))
SELFTESTS := model_selftest host_selftest spill_selftest
UNIT_TESTS = $(filter-out $(SELFTESTS) $(foreach b,$(BUILDS),$(call TOP_LEVEL_TESTS,$(b))),$(TESTS))
COVER_TESTS ?= $(filter-out $(SELFTESTS),$(TESTS))

define COVERAGE_REPORT
	@status=0; $(foreach b,$(BUILDS),$(PYTHON) scripts/coverage.py --build $(b) \
	  --filelist rtl/atr_$(b).f --exclusions dv/coverage_exclusions.tsv --dir $(BUILD_DIR) \
	  --report $(BUILD_DIR)/coverage_$(b).txt \
	  $(filter $(COVER_TESTS),$(UNIT_TESTS) $(call TOP_LEVEL_TESTS,$(b))) || status=1;) \
	  $(PYTHON) scripts/coverage.py --covers --filelist rtl/atr_default.f \
	  --exclusions dv/coverage_exclusions.tsv --dir $(BUILD_DIR) \
	  --report $(BUILD_DIR)/coverage_points.txt $(COVER_TESTS) || status=1; \
	  exit $$status
endef

coverage: $(COVER_TESTS)
	$(COVERAGE_REPORT)
	$(FINISHED)

# The report alone, from the results already in BUILD_DIR
coverage-report:
	$(COVERAGE_REPORT)

# MUTANTS AND MODELS
# Every enabled fault of dv/mutants/table.tsv is a target mutant-<id>. Its test runs first in
# this tree, as the baseline, and then on a copy of the tree with the fault applied.
MUTANTS := $(shell $(PYTHON) scripts/mutants.py list)
mutant_id = $(word 1,$(subst :, ,$(1)))

define MUTANT_RULES
.PHONY: mutant-$(call mutant_id,$(1))
mutant-$(call mutant_id,$(1)): $(word 2,$(subst :, ,$(1)))
	@$(PYTHON) scripts/mutants.py apply $(call mutant_id,$(1))
endef
$(foreach m,$(MUTANTS),$(eval $(call MUTANT_RULES,$(m))))

mutants: $(foreach m,$(MUTANTS),mutant-$(call mutant_id,$(m)))
	@$(PYTHON) scripts/mutants.py report
	$(FINISHED)

model:
	@model/run.sh

clean:
	rm -rf build

FORCE:

# SYNTHESIS AND LAYOUT
# Both run the OpenROAD flow scripts with syn/config.mk and leave their products under
# build/syn. SYN_BLOCK, SYN_BUILD, SYN_FLIST, SYN_FILES and SYN_PARAMS choose the block and
# its sizes. The layout takes the top at the reduced sizes PNR_PARAMS unless SYN_PARAMS is given.
SYN_BLOCK ?= atr_top
SYN_CORES ?= 4
PNR_PARAMS ?= Flows=32 Paths=1 FineSlots=8 CoarseSlots=8
SYN_WORK = $(CURDIR)/build/syn/$(SYN_BLOCK)
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
           SYN_BLOCK=$(SYN_BLOCK) NUM_CORES=$(SYN_CORES)
SYN_SIZES = $(if $(filter command line,$(origin SYN_PARAMS)),,SYN_PARAMS='$(PNR_PARAMS)')

.PHONY: synth pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	$(SYN_FLOW) WORK_HOME=$(SYN_WORK)/synth synth
	$(SYN_FLOW) WORK_HOME=$(SYN_WORK)/synth OPENROAD_CMD='sta -exit' \
	  RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing run >/dev/null
	@syn/report.sh synth $(SYN_WORK)/synth $(SYN_BLOCK)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	$(SYN_FLOW) WORK_HOME=$(SYN_WORK)/pnr $(SYN_SIZES) finish
	$(SYN_FLOW) WORK_HOME=$(SYN_WORK)/pnr $(SYN_SIZES) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check run >/dev/null
	@syn/report.sh pnr $(SYN_WORK)/pnr $(SYN_BLOCK)

# GATE-LEVEL SIMULATION
# gls-B synthesizes the top of build B (min or default) at its layout sizes GLS_PARAMS_B with
# the flow of make synth. The netlist then takes test GLS_TEST_B of the harness's host area in
# Verilator, through the stand-in top of dv/gls, with each cell replaced by the function of its
# Liberty view, and the start from X of dv/gls/tb_gls_xstart.sv in Icarus on the ASAP7 cell
# models of the platform. Both use the macro models of dv/unit/common/macros. gls-rtl-B runs
# the same test on the RTL at the same sizes. Synthesis alone takes 40 minutes or more and
# several GB, so CI runs none of this. The tests reuse the netlist of an earlier gls-synth-B.
# The C++ of the netlist image is compiled at GLS_OPT with GLS_JOBS jobs.
# The spill unit has exactly 4,096 slots and a 16-bit flow space, so the default build keeps
# both and is cut down in paths and wheel slots only.
GLS_PARAMS_min := Flows=32 FlowSpaceLog2=12 Paths=1 FineSlots=8 CoarseSlots=8 SpillEn=0 \
                  PathEn=0 TelEn=0
GLS_PARAMS_default := Flows=4096 FlowSpaceLog2=16 Paths=2 FineSlots=8 CoarseSlots=8 SpillEn=1 \
                      PathEn=1 TelEn=1
GLS_TEST_min := +TEST=idle
GLS_TEST_default := +TEST=reset
GLS_TIMEOUT ?= 14400
GLS_OPT ?= -O0
GLS_JOBS ?= 4
GLS_WORK = $(CURDIR)/build/gls/$*
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_FILES = $(sort $(wildcard $(GLS_CELLS)/*RVT*.v)) $(GLS_CELLS)/empty.v
GLS_MACROS := dv/unit/common/macros/atr_macro_census_pkg.sv \
              $(filter-out %_pkg.sv,$(sort $(wildcard dv/unit/common/macros/*.sv)))
GLS_PKGS := +incdir+rtl/common $(filter %_pkg.sv,$(shell cat rtl/atr_min.f))
GLS_TB = $(filter-out -f rtl/atr_min.f,$(call HOST_AREA_SRCS,min)) $(HOST_AREA_FLAGS)
GLS_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
           asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
           asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz \
           asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
           $(patsubst %,fakeram7_%.lib,$(shell sed -n 's/^SYN_MACROS = //p' syn/config.mk)) \
           $(patsubst %,fakeregfile_%.lib,$(shell sed -n 's/^SYN_REGFILES = //p' syn/config.mk)))
GLS_FLAGS = -Wno-WIDTH $(addprefix -G,$(GLS_PARAMS_$*)) \
            $(addprefix +define+ATR_NETLIST_,$(GLS_PARAMS_$*))

.PHONY: gls gls-rtl
.SECONDARY: $(foreach b,$(BUILDS),gls-synth-$(b) gls-test-$(b) gls-xstart-$(b) \
              build/gls/$(b)/netlist.txt build/gls/$(b)/atr_top_netlist_flat.v)

gls: gls-min gls-default

gls-rtl: gls-rtl-min gls-rtl-default

gls-%: gls-test-% gls-xstart-%
	@scripts/gls.sh report $(GLS_WORK)

gls-synth-%: FORCE
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; exit 1; }
	$(SYN_FLOW) SYN_BUILD=$* SYN_PARAMS='$(GLS_PARAMS_$*)' WORK_HOME=$(GLS_WORK)/synth synth
	@scripts/gls.sh netlist $(GLS_WORK)

# The netlist checks take the netlist of an earlier gls-synth-B when there is one.
build/gls/%/netlist.txt:
	@$(MAKE) --no-print-directory gls-synth-$*

build/gls/%/atr_top_netlist_flat.v: build/gls/%/netlist.txt
	@scripts/gls.sh flatten $(GLS_WORK) $(GLS_LIBS)

gls-test-%: build/gls/%/atr_top_netlist_flat.v
	@GLS_OPT=$(GLS_OPT) GLS_JOBS=$(GLS_JOBS) scripts/gls.sh image $(GLS_WORK) tb_atr_top \
	  $(VERILATOR_SIM) $(GLS_FLAGS) $(GLS_PKGS) $(GLS_MACROS) $(GLS_WORK)/atr_top_netlist_flat.v \
	  dv/gls/atr_top_gls.sv $(GLS_TB)
	@BUILD_DIR=build/gls/$* scripts/run_test.sh host tb_atr_top 1 $(GLS_TIMEOUT) \
	  '$(GLS_TEST_$*)' netlist --
	@test "$$(cat build/gls/$*/host/status)" = pass

gls-xstart-%: build/gls/%/netlist.txt
	@scripts/gls.sh xstart $(GLS_WORK) $(GLS_CELL_FILES) $(GLS_MACROS)

gls-rtl-%: FORCE
	@BUILD_DIR=build/gls/$* scripts/build_image.sh rtl tb_atr_top -- $(VERILATOR_SIM) \
	  $(HOST_AREA_FLAGS) $(addprefix -G,$(GLS_PARAMS_$*)) $(call HOST_AREA_SRCS,$*)
	@BUILD_DIR=build/gls/$* scripts/run_test.sh rtl_host tb_atr_top 1 $(GLS_TIMEOUT) \
	  '$(GLS_TEST_$*)' rtl --
	@test "$$(cat build/gls/$*/rtl_host/status)" = pass

# FORMAL
# Each word of FORMAL_TASKS is <unit>_<task>, a task of formal/atr_<unit>.sby that runs in
# build/formal/<unit>_<task>. scripts/formal_check.py judges each from its status and log: a
# proof passes only as PASS, and a task named in FORMAL_FAILS_<unit>_<task> passes only when
# exactly that assertion fails in exactly that step. A failed, undecided, timed-out or missing
# result fails the target. Tasks are independent and can run with -j.
SBY ?= sby
FORMAL_TASKS := wheel_safety wheel_progress ccu_bounds ctx_reject ctx_inflight \
                grant_ownership grant_wayback grant_publish grant_doorbell grant_progress \
                grant_tight grant_failover grant_probe grant_probetight
FORMAL_FAILS_grant_tight := Progress_A 33
FORMAL_FAILS_grant_probetight := ProbeProgress_A 32

# Each task file sets its own timeout. This guard, above the longest of them, only stops a run
# that hangs outside the solvers.
FORMAL_GUARD := 3000

formal_unit = $(firstword $(subst _, ,$(1)))
formal_task = $(lastword $(subst _, ,$(1)))

.PHONY: formal

formal:
	@status=0; $(MAKE) --no-print-directory -k $(FORMAL_TASKS:%=formal-%) || status=1; \
	  for t in $(FORMAL_TASKS); do cat build/formal/$$t.result 2> /dev/null || \
	    { printf '%-20s FAILED (no result)\n' $$t; status=1; }; done; \
	  exit $$status
	$(FINISHED)

# Deliberate test bugs of dv/sva/faults.tsv, each applied to a copy of the tree, show that the
# simulation tests evaluate the bound formal checkers.
.PHONY: sva-faults
sva-faults:
	@$(PYTHON) scripts/sva_faults.py

formal-%: FORCE
	@mkdir -p build/formal
	@rm -rf build/formal/$* build/formal/$*.result
	@cd formal && timeout $(FORMAL_GUARD) $(SBY) -f -d ../build/formal/$* \
	  atr_$(call formal_unit,$*).sby $(call formal_task,$*) > /dev/null 2>&1 || true
	@$(PYTHON) scripts/formal_check.py formal/atr_$(call formal_unit,$*).sby \
	  $(call formal_task,$*) build/formal/$* $* $(if $(FORMAL_FAILS_$*),--fails $(FORMAL_FAILS_$*)) || \
	  { if [ -f build/formal/$*/logfile.txt ]; then tail -n 20 build/formal/$*/logfile.txt >&2; fi; \
	    exit 1; }
