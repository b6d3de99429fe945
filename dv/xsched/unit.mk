# Slot schedule: unit testbench at two frame lengths, standalone lint and proofs.
XSCHED_BUILD := $(BUILD)/xsched
XSCHED_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
XSCHED_RTL := $(XSCHED_IFS) -f rtl/ldr_xsched.f
XSCHED_DEPS := rtl/ldr_pkg.sv $(wildcard rtl/ldr_*_if.sv) $(wildcard rtl/ldr_xsched*.sv) \
  rtl/chk/ldr_xsched_chk.sv dv/xsched/tb_xsched.sv
XSCHED_VFLAGS := --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
  -Wno-lint -Wno-style --top-module tb_xsched
XSCHED_RUN := +verilator+rand+reset+2

# build name, FrameCycles, frames per channel number, seeds
XSCHED_CONFIGS := f512:512:48:1,2,3 f4096:4096:8:4

TESTS += test-xsched
LINT += lint-xsched
FORMAL += formal-xsched

.PHONY: test-xsched lint-xsched formal-xsched

$(XSCHED_BUILD)/%/Vtb_xsched: $(XSCHED_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(XSCHED_VFLAGS) --Mdir $(@D) \
	  -GFrameCycles=$(word 2,$(subst :, ,$(filter $*:%,$(XSCHED_CONFIGS)))) \
	  -GFramesPerChannel=$(word 3,$(subst :, ,$(filter $*:%,$(XSCHED_CONFIGS)))) \
	  $(XSCHED_RTL) rtl/chk/ldr_xsched_chk.sv dv/xsched/tb_xsched.sv \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-xsched: $(foreach c,$(XSCHED_CONFIGS),$(XSCHED_BUILD)/$(firstword $(subst :, ,$(c)))/Vtb_xsched)
	@set -e; for c in $(XSCHED_CONFIGS); do \
	  name=$${c%%:*}; seeds=$${c##*:}; \
	  for s in $${seeds//,/ }; do \
	    log=$(XSCHED_BUILD)/$$name/seed_$$s.log; \
	    $(XSCHED_BUILD)/$$name/Vtb_xsched +verilator+seed+$$s $(XSCHED_RUN) $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 \
	      || (tail -5 $$log; exit 1); \
	    grep -q '^PASS' $$log || (tail -5 $$log; exit 1); \
	    echo "$$(grep -h '^PASS' $$log) seed $$s"; \
	  done; \
	done

lint-xsched:
	$(VLINT) --top-module ldr_xsched_wrap $(XSCHED_RTL) rtl/chk/ldr_xsched_chk.sv \
	  dv/xsched/ldr_xsched_wrap.sv
	$(VLINT) --top-module ldr_xsched_wrap -GFrameCycles=512 $(XSCHED_RTL) \
	  rtl/chk/ldr_xsched_chk.sv dv/xsched/ldr_xsched_wrap.sv
	$(SLANG) -q --top ldr_xsched_wrap $(XSCHED_RTL) rtl/chk/ldr_xsched_chk.sv \
	  dv/xsched/ldr_xsched_wrap.sv
	$(SLANG) -q --top ldr_xsched_wrap -G FrameCycles=512 $(XSCHED_RTL) rtl/chk/ldr_xsched_chk.sv \
	  dv/xsched/ldr_xsched_wrap.sv

formal-xsched:
	@mkdir -p $(XSCHED_BUILD)
	$(SBY) -f --prefix $(XSCHED_BUILD)/fv dv/xsched/ldr_xsched.sby release lookahead
