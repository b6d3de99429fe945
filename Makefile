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
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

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
# synth runs the OpenROAD flow's synthesis at full size. pnr takes the block to a routed
# layout at a reduced word count (LDR_WORDS_LOG2=13, one macro per bank).
FLOW_HOME ?= /opt/orfs/flow
FLOW_RUN = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/flow/$(1) FLOW_VARIANT=$(1) NUM_CORES=$$(nproc) TMPDIR=/tmp
synth:
	$(call FLOW_RUN,full) LDR_WORDS_LOG2=19 synth
# timing stops after the floorplan, whose report holds setup and hold slack with ideal
# clocks at the reduced word count.
timing:
	$(call FLOW_RUN,reduced) LDR_WORDS_LOG2=13 floorplan
pnr:
	$(call FLOW_RUN,reduced) LDR_WORDS_LOG2=13
