# Register file: unit testbench, standalone lint, header and table check, and proof.
REGS_BUILD := $(BUILD)/regs
REGS_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
REGS_RTL := $(REGS_IFS) -f rtl/ldr_regs.f
REGS_DEPS := rtl/ldr_pkg.sv $(wildcard rtl/ldr_*_if.sv) $(wildcard rtl/ldr_regs*.sv) \
  rtl/chk/ldr_regs_chk.sv dv/regs/ldr_regs_wrap.sv dv/regs/tb_regs.sv
REGS_VFLAGS := --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
  -Wno-lint -Wno-style --top-module tb_regs
REGS_RUN := +verilator+rand+reset+2

# build name, FrameCycles, random frames, seeds
REGS_CONFIGS := f512:512:40:1,2,3 f4096:4096:8:4

TESTS += test-regs
LINT += lint-regs
FORMAL += formal-regs

.PHONY: test-regs lint-regs formal-regs regs-header

$(REGS_BUILD)/%/Vtb_regs: $(REGS_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(REGS_VFLAGS) --Mdir $(@D) \
	  -GFrameCycles=$(word 2,$(subst :, ,$(filter $*:%,$(REGS_CONFIGS)))) \
	  -GRandomFrames=$(word 3,$(subst :, ,$(filter $*:%,$(REGS_CONFIGS)))) \
	  $(REGS_RTL) rtl/chk/ldr_regs_chk.sv dv/regs/ldr_regs_wrap.sv dv/regs/tb_regs.sv \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# The committed header and the register table of the interface page must match the map.
regs-header:
	@mkdir -p $(REGS_BUILD)
	$(PYTHON) sw/gen_regs.py sw/ldr_regs.tsv --header $(REGS_BUILD)/ldr_regs.h \
	  --table $(REGS_BUILD)/regs_table.rst --doc doc/interface.rst
	cmp $(REGS_BUILD)/ldr_regs.h sw/ldr_regs.h

test-regs: regs-header $(foreach c,$(REGS_CONFIGS),$(REGS_BUILD)/$(firstword $(subst :, ,$(c)))/Vtb_regs)
	@set -e; for c in $(REGS_CONFIGS); do \
	  name=$${c%%:*}; seeds=$${c##*:}; \
	  for s in $${seeds//,/ }; do \
	    log=$(REGS_BUILD)/$$name/seed_$$s.log; \
	    $(REGS_BUILD)/$$name/Vtb_regs +verilator+seed+$$s $(REGS_RUN) $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 \
	      || (tail -5 $$log; exit 1); \
	    grep -q '^PASS tb_regs' $$log || (tail -5 $$log; exit 1); \
	    grep -q '^FAIL' $$log && (tail -5 $$log; exit 1); \
	    echo "$$(grep -h '^PASS tb_regs' $$log) seed $$s"; \
	  done; \
	done

lint-regs: regs-header
	$(VLINT) --top-module ldr_regs_wrap $(REGS_RTL) rtl/chk/ldr_regs_chk.sv \
	  dv/regs/ldr_regs_wrap.sv
	$(VLINT) --top-module ldr_regs_wrap -GFrameCycles=512 $(REGS_RTL) rtl/chk/ldr_regs_chk.sv \
	  dv/regs/ldr_regs_wrap.sv
	$(SLANG) -q --top ldr_regs_wrap $(REGS_RTL) rtl/chk/ldr_regs_chk.sv dv/regs/ldr_regs_wrap.sv
	$(SLANG) -q --top ldr_regs_wrap -G FrameCycles=512 $(REGS_RTL) rtl/chk/ldr_regs_chk.sv \
	  dv/regs/ldr_regs_wrap.sv

formal-regs:
	@mkdir -p $(REGS_BUILD)
	$(SBY) -f --prefix $(REGS_BUILD)/fv dv/regs/ldr_regs.sby apb
