# Scrub and rebuild: unit testbench with the real share array, standalone lint, the port path check and proofs.
SCRUB_BUILD := $(BUILD)/scrub
SCRUB_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
SCRUB_RTL := $(SCRUB_IFS) -f rtl/ldr_codec.f -f rtl/ldr_scrub.f
SCRUB_SIM_RTL := $(SCRUB_RTL) -f rtl/ldr_share.f rtl/chk/ldr_share_chk.sv rtl/chk/ldr_scrub_chk.sv
SCRUB_DEPS := rtl/ldr_pkg.sv $(wildcard rtl/ldr_*_if.sv) $(wildcard rtl/ldr_scrub*.sv) \
  $(wildcard rtl/ldr_share*.sv) rtl/ldr_sram.sv rtl/ldr_enc.sv rtl/chk/ldr_scrub_chk.sv \
  dv/scrub/tb_scrub.sv
SCRUB_VFLAGS := --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
  -Wno-lint -Wno-style --top-module tb_scrub
SCRUB_RUN := +verilator+rand+reset+2

# build name, FrameCycles, WordsLog2, seeds
SCRUB_CONFIGS := w10_f512:512:10:1,2,3 w8_f1024:1024:8:4

TESTS += test-scrub
LINT += lint-scrub
FORMAL += formal-scrub

.PHONY: test-scrub lint-scrub formal-scrub

$(SCRUB_BUILD)/%/Vtb_scrub: $(SCRUB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(SCRUB_VFLAGS) --Mdir $(@D) \
	  -GFrameCycles=$(word 2,$(subst :, ,$(filter $*:%,$(SCRUB_CONFIGS)))) \
	  -GWordsLog2=$(word 3,$(subst :, ,$(filter $*:%,$(SCRUB_CONFIGS)))) \
	  $(SCRUB_SIM_RTL) dv/scrub/tb_scrub.sv \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-scrub: $(foreach c,$(SCRUB_CONFIGS),$(SCRUB_BUILD)/$(firstword $(subst :, ,$(c)))/Vtb_scrub)
	@set -e; for c in $(SCRUB_CONFIGS); do \
	  name=$${c%%:*}; seeds=$${c##*:}; \
	  for s in $${seeds//,/ }; do \
	    log=$(SCRUB_BUILD)/$$name/seed_$$s.log; \
	    $(SCRUB_BUILD)/$$name/Vtb_scrub +seed=$$s +verilator+seed+$$s $(SCRUB_RUN) $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 \
	      || (tail -5 $$log; exit 1); \
	    grep -q '^PASS' $$log || (tail -5 $$log; exit 1); \
	    grep -h '^METRIC' $$log | sed "s/^/$$name seed $$s /"; \
	    grep -h '^PASS' $$log; \
	  done; \
	done

lint-scrub:
	$(VLINT) --top-module ldr_scrub_wrap $(SCRUB_RTL) rtl/chk/ldr_scrub_chk.sv \
	  dv/scrub/ldr_scrub_wrap.sv
	$(VLINT) --top-module ldr_scrub_wrap -GFrameCycles=512 -GWordsLog2=10 $(SCRUB_RTL) \
	  rtl/chk/ldr_scrub_chk.sv dv/scrub/ldr_scrub_wrap.sv
	$(SLANG) -q --top ldr_scrub_wrap $(SCRUB_RTL) rtl/chk/ldr_scrub_chk.sv \
	  dv/scrub/ldr_scrub_wrap.sv
	$(SLANG) -q --top ldr_scrub_wrap -G FrameCycles=512 -G WordsLog2=10 $(SCRUB_RTL) \
	  rtl/chk/ldr_scrub_chk.sv dv/scrub/ldr_scrub_wrap.sv
	@mkdir -p $(SCRUB_BUILD)
	$(YOSYS) -q -l $(SCRUB_BUILD)/paths.log -p 'read_slang --top ldr_scrub_wrap $(SCRUB_RTL) dv/scrub/ldr_scrub_wrap.sv; script dv/scrub/ldr_scrub_paths.ys'

formal-scrub:
	@mkdir -p $(SCRUB_BUILD)
	$(SBY) -f --prefix $(SCRUB_BUILD)/fv dv/scrub/ldr_scrub.sby bmc
