# Ladder-CCDL build, lint, test and sign-off targets.
SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
PYTHON ?= python3
export TMPDIR ?= /tmp

VLINT := $(VERILATOR) --lint-only -Wall
TOP_F := rtl/ldr.f

# PARALLEL JOBS
# Verilator runs its own make for every testbench, outside the jobserver, so each build
# gets a quarter of the cores and make -j supplies the rest of the parallelism.
NPROC ?= $(shell nproc)
VJOBS ?= $(shell echo $$(( ($(NPROC) + 3) / 4 )))

# COMPILER CACHE
# Every testbench compiles the same Verilator runtime, and a mutant changes one line.
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# COVERAGE BUILDS
# Every simulation names its own coverage file. A build without coverage ignores it.
COVERAGE ?=
VCOV = $(if $(COVERAGE),--coverage-line --coverage-user dv/cover/ldr_cover.vlt)
COV_FILE = +verilator+coverage+file+$(1)
COVER_BUILD := $(BUILD)/cover

TESTS :=
FORMAL :=
LINT :=

.PHONY: all ci lint test elab formal model mutants coverage pnr synth timing clean
all: ci
ci: lint elab coverage formal mutants

include $(sort $(wildcard dv/*/unit.mk))

# LINT
lint: $(LINT)
	$(VLINT) --top-module ldr_top -f $(TOP_F)
	$(VLINT) --top-module ldr_top -DLDR_ASAP7 -f $(TOP_F) syn/fakeram7_2048x39.sv
	$(SLANG) -q --top ldr_top -f $(TOP_F)
	$(SLANG) -q --top ldr_top -DLDR_ASAP7 -f $(TOP_F) syn/fakeram7_2048x39.sv

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	LDR_ELAB_DIR=$(BUILD)/elab $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test: $(TESTS)
formal: $(FORMAL)

# COVERAGE
# The tests run in their own build folder with coverage on. A failing test still
# leaves its coverage for the report, and then fails the target. The top-level build
# goes first because it is the longest.
coverage:
	@mkdir -p $(COVER_BUILD) && find $(COVER_BUILD) -name '*.dat' -delete
	@status=0; \
	$(MAKE) -k BUILD=$(COVER_BUILD) COVERAGE=1 test-top $(filter-out test-top,$(TESTS)) || status=1; \
	$(PYTHON) dv/cover/coverage.py --build $(COVER_BUILD) || status=1; \
	exit $$status

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/mutants.py run --jobs $(NPROC)

clean:
	rm -rf $(BUILD)

# SYNTHESIS AND LAYOUT
# synth runs the flow's synthesis at full size and reports setup slack per clock on its
# netlist. pnr lays out one unit (UNIT=link, axi, arb, share, codec, xsched, frame, scx,
# scrub, fault, regs or top) at UNIT_WORDS_LOG2.
FLOW_HOME ?= /opt/orfs/flow
FLOW_CORES ?= 4
STA ?= sta
OPENROAD ?= openroad
UNIT ?= link
UNIT_WORDS_LOG2 ?= 13
FLOW_RUN = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/flow/$(1) FLOW_VARIANT=$(1) NUM_CORES=$(FLOW_CORES) TMPDIR=/tmp
FULL_RESULTS := $(BUILD)/flow/full/results/asap7/ldr_top/full

# A variable of the flow as the flow's own makefile sets it
FLOW_VAR = $$($(MAKE) -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/flow/$(1) FLOW_VARIANT=$(1) $(2) --no-print-directory \
  print-$(3) | sed -n 's/^$(3): //p')

synth:
	$(call FLOW_RUN,full) LDR_WORDS_LOG2=19 synth
	LDR_LIBS="$(call FLOW_VAR,full,,WC_LIB_FILES)" LDR_NETLIST=$(FULL_RESULTS)/1_2_yosys.v \
	  LDR_REPORT=$(BUILD)/flow/full/synth_timing.txt DESIGN_NAME=ldr_top \
	  SDC_FILE=syn/constraint.sdc $(STA) -no_init -no_splash -exit syn/synth_timing.tcl
	$(PYTHON) syn/check_reports.py synth $(BUILD)/flow/full
	LDR_LIBS="$(call FLOW_VAR,full,,WC_LIB_FILES)" LDR_NETLIST=$(FULL_RESULTS)/1_2_yosys.v \
	  LDR_REPORT=$(BUILD)/flow/full/port_paths.txt DESIGN_NAME=ldr_top \
	  $(STA) -no_init -no_splash -exit syn/port_paths.tcl > $(BUILD)/flow/full/port_paths.log 2>&1
	cat $(BUILD)/flow/full/port_paths.txt

# timing stops after the floorplan, whose report holds setup and hold slack with ideal
# clocks at the reduced word count.
timing:
	$(call FLOW_RUN,reduced) LDR_WORDS_LOG2=13 floorplan

UNIT_VARS = LDR_UNIT=$(UNIT) LDR_WORDS_LOG2=$(UNIT_WORDS_LOG2)

pnr:
	$(call FLOW_RUN,$(UNIT)) $(UNIT_VARS)
	LDR_WC_LIBS="$(call FLOW_VAR,$(UNIT),$(UNIT_VARS),WC_LIB_FILES)" \
	  LDR_BC_LIBS="$(call FLOW_VAR,$(UNIT),$(UNIT_VARS),BC_LIB_FILES)" \
	  PLATFORM_DIR="$(call FLOW_VAR,$(UNIT),$(UNIT_VARS),PLATFORM_DIR)" \
	  LDR_RESULTS="$(call FLOW_VAR,$(UNIT),$(UNIT_VARS),RESULTS_DIR)" \
	  LDR_REPORT=$(BUILD)/flow/$(UNIT)/layout_timing.txt \
	  $(OPENROAD) -no_init -exit syn/layout_timing.tcl > $(BUILD)/flow/$(UNIT)/layout_timing.log 2>&1
	$(PYTHON) syn/check_reports.py pnr $(BUILD)/flow/$(UNIT)

# gls synthesizes the block at 2^12 words and 512-cycle frames, then runs two tests on the
# netlist in Icarus with the PDK's cell models where they lie: the lockstep AXI test on
# four copies and the reset test on one copy started from unknown state.
IVERILOG ?= iverilog
VVP ?= vvp
GLS_CELLS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
  AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v \
  SIMPLE_RVT_TT_201020.v)
GLS_NETLIST := $(BUILD)/flow/gls/results/asap7/ldr_top/gls/1_2_yosys.v
GLS_SOURCES := $(GLS_CELLS) syn/fakeram7_2048x39.sv $(GLS_NETLIST)
.PHONY: gls gls-rtl

gls:
	$(call FLOW_RUN,gls) LDR_WORDS_LOG2=12 LDR_FRAME_CYCLES=512 LDR_GROUPS=1 synth
	@mkdir -p $(BUILD)/gls
	$(IVERILOG) -g2012 -DLDR_GLS_NETLIST -o $(BUILD)/gls/top.vvp -s ldr_gls_top rtl/ldr_pkg.sv \
	  $(GLS_SOURCES) dv/common/ldr_phy_model.sv dv/gls/ldr_gls_top.sv > $(BUILD)/gls/top_build.log 2>&1
	$(VVP) -n $(BUILD)/gls/top.vvp > $(BUILD)/gls/top.log 2>&1; tail -5 $(BUILD)/gls/top.log
	grep -q '^PASS' $(BUILD)/gls/top.log
	$(IVERILOG) -g2012 -o $(BUILD)/gls/reset.vvp -s ldr_gls_reset $(GLS_SOURCES) \
	  dv/gls/ldr_gls_reset.v > $(BUILD)/gls/reset_build.log 2>&1
	$(VVP) -n $(BUILD)/gls/reset.vvp > $(BUILD)/gls/reset.log 2>&1; tail -5 $(BUILD)/gls/reset.log
	grep -q '^PASS' $(BUILD)/gls/reset.log

# gls-rtl runs the lockstep AXI test of gls on the RTL in Verilator. The run takes seconds
# where the netlist run takes hours.
GLS_RTL_FLAGS := --binary --timing -j $(VJOBS) --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module ldr_gls_top

gls-rtl:
	@mkdir -p $(BUILD)/gls-rtl
	$(VERILATOR) $(GLS_RTL_FLAGS) --Mdir $(BUILD)/gls-rtl -o ldr_gls_top -f $(TOP_F) \
	  dv/common/ldr_phy_model.sv dv/gls/ldr_gls_top.sv > $(BUILD)/gls-rtl/build.log 2>&1 || \
	  { tail -40 $(BUILD)/gls-rtl/build.log; exit 1; }
	$(BUILD)/gls-rtl/ldr_gls_top > $(BUILD)/gls-rtl/top.log 2>&1; tail -5 $(BUILD)/gls-rtl/top.log
	grep -q '^PASS' $(BUILD)/gls-rtl/top.log
