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

TESTS :=
FORMAL :=
LINT :=

.PHONY: all ci lint test elab formal model mutants pnr synth timing clean
all: ci
ci: lint elab test formal mutants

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

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/mutants.py run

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
