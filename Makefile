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

.PHONY: all ci lint test elab formal model mutants pnr synth clean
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
