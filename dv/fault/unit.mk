# Fault policy: four-channel testbench, two-copy harness, standalone lint and the proof.
FAULT_BUILD := $(BUILD)/fault
FAULT_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
FAULT_RTL := $(FAULT_IFS) -f rtl/ldr_fault.f
FAULT_DEPS := rtl/ldr_pkg.sv $(wildcard rtl/ldr_*_if.sv) $(wildcard rtl/ldr_fault*.sv) \
  rtl/chk/ldr_fault_chk.sv dv/fault/tb_fault.sv dv/fault/tb_fault_pair.sv \
  dv/fault/ldr_fault_wrap.sv dv/fault/ldr_fault_fv.sv
FAULT_VFLAGS := --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
  -Wno-lint -Wno-style
FAULT_RUN := +verilator+rand+reset+2

# build name, FrameCycles, WordsLog2, seeds
FAULT_CONFIGS := f512:512:8:1,2,3 f1024:1024:10:4
FAULT_PAIR_SEEDS := 1 2

TESTS += test-fault
LINT += lint-fault
FORMAL += formal-fault

.PHONY: test-fault lint-fault formal-fault

$(FAULT_BUILD)/%/Vtb_fault: $(FAULT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(FAULT_VFLAGS) --top-module tb_fault --Mdir $(@D) \
	  -GFrameCycles=$(word 2,$(subst :, ,$(filter $*:%,$(FAULT_CONFIGS)))) \
	  -GWordsLog2=$(word 3,$(subst :, ,$(filter $*:%,$(FAULT_CONFIGS)))) \
	  $(FAULT_RTL) rtl/chk/ldr_fault_chk.sv dv/fault/tb_fault.sv \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(FAULT_BUILD)/pair/Vtb_fault_pair: $(FAULT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(FAULT_VFLAGS) --top-module tb_fault_pair --Mdir $(@D) \
	  $(FAULT_RTL) rtl/chk/ldr_fault_chk.sv dv/fault/ldr_fault_wrap.sv dv/fault/ldr_fault_fv.sv \
	  dv/fault/tb_fault_pair.sv > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-fault: $(foreach c,$(FAULT_CONFIGS),$(FAULT_BUILD)/$(firstword $(subst :, ,$(c)))/Vtb_fault) \
  $(FAULT_BUILD)/pair/Vtb_fault_pair
	@set -e; for c in $(FAULT_CONFIGS); do \
	  name=$${c%%:*}; seeds=$${c##*:}; \
	  for s in $${seeds//,/ }; do \
	    log=$(FAULT_BUILD)/$$name/seed_$$s.log; \
	    $(FAULT_BUILD)/$$name/Vtb_fault +verilator+seed+$$s $(FAULT_RUN) $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 \
	      || (tail -5 $$log; exit 1); \
	    grep -q '^PASS' $$log || (tail -5 $$log; exit 1); \
	    echo "$$(grep -h '^PASS' $$log) seed $$s"; \
	  done; \
	done
	@set -e; for s in $(FAULT_PAIR_SEEDS); do \
	  log=$(FAULT_BUILD)/pair/seed_$$s.log; \
	  $(FAULT_BUILD)/pair/Vtb_fault_pair +verilator+seed+$$s $(FAULT_RUN) $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 \
	    || (tail -5 $$log; exit 1); \
	  grep -q '^PASS' $$log || (tail -5 $$log; exit 1); \
	  echo "$$(grep -h '^PASS' $$log) seed $$s"; \
	done

lint-fault:
	$(VLINT) --top-module ldr_fault_wrap $(FAULT_RTL) rtl/chk/ldr_fault_chk.sv \
	  dv/fault/ldr_fault_wrap.sv
	$(VLINT) --top-module ldr_fault_wrap -GFrameCycles=512 -GWordsLog2=8 $(FAULT_RTL) \
	  rtl/chk/ldr_fault_chk.sv dv/fault/ldr_fault_wrap.sv
	$(SLANG) -q --top ldr_fault_wrap $(FAULT_RTL) rtl/chk/ldr_fault_chk.sv \
	  dv/fault/ldr_fault_wrap.sv
	$(SLANG) -q --top ldr_fault_wrap -G FrameCycles=512 -G WordsLog2=8 $(FAULT_RTL) \
	  rtl/chk/ldr_fault_chk.sv dv/fault/ldr_fault_wrap.sv

formal-fault:
	@mkdir -p $(FAULT_BUILD)
	$(SBY) -f --prefix $(FAULT_BUILD)/fv dv/fault/ldr_fault.sby same checks
