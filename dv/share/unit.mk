# Share array: unit tests at three sizes, standalone lint in both SRAM builds and a
# bounded proof of the read path.
SHARE_BUILD := $(BUILD)/share
SHARE_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
SHARE_RTL := $(SHARE_IFS) -f rtl/ldr_share.f
SHARE_ASAP7 := -DLDR_ASAP7 syn/fakeram7_2048x39.sv
SHARE_DEPS := rtl/ldr_pkg.sv $(wildcard rtl/ldr_*_if.sv) rtl/ldr_sram.sv $(wildcard rtl/ldr_share*.sv) \
  rtl/chk/ldr_share_chk.sv syn/fakeram7_2048x39.sv dv/share/tb_share.sv
SHARE_VFLAGS := --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --top-module tb_share
SHARE_RUN := +verilator+rand+reset+2

# build name, WordsLog2, extra sources, seeds
SHARE_CONFIGS := w10:10::1,2,3 w14:14::4 asap7_w14:14:asap7:5

TESTS += test-share
LINT += lint-share
FORMAL += formal-share

.PHONY: test-share lint-share formal-share

$(SHARE_BUILD)/%/Vtb_share: $(SHARE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(SHARE_VFLAGS) --Mdir $(@D) \
	  -GWordsLog2=$(word 2,$(subst :, ,$(filter $*:%,$(SHARE_CONFIGS)))) \
	  $(SHARE_RTL) $(if $(findstring asap7,$*),$(SHARE_ASAP7)) rtl/chk/ldr_share_chk.sv \
	  dv/share/tb_share.sv > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-share: $(foreach c,$(SHARE_CONFIGS),$(SHARE_BUILD)/$(firstword $(subst :, ,$(c)))/Vtb_share)
	@set -e; for c in $(SHARE_CONFIGS); do \
	  name=$${c%%:*}; seeds=$${c##*:}; \
	  for s in $${seeds//,/ }; do \
	    log=$(SHARE_BUILD)/$$name/seed_$$s.log; \
	    $(SHARE_BUILD)/$$name/Vtb_share +verilator+seed+$$s $(SHARE_RUN) $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 \
	      || (tail -5 $$log; exit 1); \
	    grep -q '^PASS' $$log || (tail -5 $$log; exit 1); \
	    echo "$$(grep -h '^PASS' $$log) $$name seed $$s"; \
	  done; \
	done

lint-share:
	$(VLINT) --top-module ldr_share_wrap $(SHARE_RTL) dv/share/ldr_share_wrap.sv
	$(VLINT) --top-module ldr_share_wrap $(SHARE_RTL) $(SHARE_ASAP7) dv/share/ldr_share_wrap.sv
	$(VLINT) --top-module ldr_share_wrap -GWordsLog2=10 $(SHARE_RTL) dv/share/ldr_share_wrap.sv
	$(SLANG) -q --top ldr_share_wrap $(SHARE_RTL) dv/share/ldr_share_wrap.sv
	$(SLANG) -q --top ldr_share_wrap $(SHARE_RTL) $(SHARE_ASAP7) dv/share/ldr_share_wrap.sv
	$(VLINT) --top-module tb_share $(SHARE_RTL) rtl/chk/ldr_share_chk.sv dv/share/tb_share.sv
	$(VLINT) --top-module ldr_share_formal $(SHARE_RTL) dv/share/ldr_share_wrap.sv \
	  dv/share/ldr_share_formal.sv
	$(SLANG) -q --top tb_share $(SHARE_RTL) rtl/chk/ldr_share_chk.sv dv/share/tb_share.sv

# Bounded to 12 cycles at WordsLog2 = 4, which covers a full bank queue.
formal-share:
	@mkdir -p $(SHARE_BUILD)
	$(SBY) -f -d $(SHARE_BUILD)/formal dv/share/ldr_share.sby
