# Source-congruent exchange: four-channel testbench, standalone lint and the vote proof.
SCX_BUILD := $(BUILD)/scx
SCX_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
SCX_RTL := $(SCX_IFS) -f rtl/ldr_scx.f
SCX_DEPS := rtl/ldr_pkg.sv $(wildcard rtl/ldr_*_if.sv) $(wildcard rtl/ldr_scx*.sv) \
  rtl/chk/ldr_scx_chk.sv dv/scx/ldr_scx_wrap.sv dv/scx/ldr_scx_agree_chk.sv dv/scx/tb_scx.sv
SCX_TB_SRC := rtl/chk/ldr_scx_chk.sv dv/scx/ldr_scx_wrap.sv dv/scx/ldr_scx_agree_chk.sv \
  dv/scx/tb_scx.sv
SCX_VFLAGS := --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
  -Wno-lint -Wno-style --top-module tb_scx
SCX_RUN := +verilator+rand+reset+2

# build name, FrameCycles, frames, seeds
SCX_CONFIGS := f512:512:64:1,2,3 f4096:4096:60:4

TESTS += test-scx
LINT += lint-scx
FORMAL += formal-scx

.PHONY: test-scx lint-scx formal-scx

$(SCX_BUILD)/%/Vtb_scx: $(SCX_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(SCX_VFLAGS) --Mdir $(@D) \
	  -GFrameCycles=$(word 2,$(subst :, ,$(filter $*:%,$(SCX_CONFIGS)))) \
	  -GNumFrames=$(word 3,$(subst :, ,$(filter $*:%,$(SCX_CONFIGS)))) \
	  $(SCX_RTL) $(SCX_TB_SRC) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-scx: $(foreach c,$(SCX_CONFIGS),$(SCX_BUILD)/$(firstword $(subst :, ,$(c)))/Vtb_scx)
	@set -e; for c in $(SCX_CONFIGS); do \
	  name=$${c%%:*}; seeds=$${c##*:}; \
	  for s in $${seeds//,/ }; do \
	    log=$(SCX_BUILD)/$$name/seed_$$s.log; \
	    $(SCX_BUILD)/$$name/Vtb_scx +verilator+seed+$$s $(SCX_RUN) $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 \
	      || (tail -5 $$log; exit 1); \
	    grep -q '^PASS' $$log || (tail -5 $$log; exit 1); \
	    echo "$$(grep -h '^PASS' $$log) seed $$s"; \
	  done; \
	done

lint-scx:
	$(VLINT) --top-module ldr_scx_wrap $(SCX_RTL) rtl/chk/ldr_scx_chk.sv dv/scx/ldr_scx_wrap.sv
	$(VLINT) --top-module ldr_scx_wrap -GFrameCycles=512 $(SCX_RTL) rtl/chk/ldr_scx_chk.sv \
	  dv/scx/ldr_scx_wrap.sv
	$(VLINT) --top-module ldr_scx_vote -GWordW=4 $(SCX_RTL)
	$(SLANG) -q --top ldr_scx_wrap $(SCX_RTL) rtl/chk/ldr_scx_chk.sv dv/scx/ldr_scx_wrap.sv
	$(SLANG) -q --top ldr_scx_wrap -G FrameCycles=512 $(SCX_RTL) rtl/chk/ldr_scx_chk.sv \
	  dv/scx/ldr_scx_wrap.sv

formal-scx:
	@mkdir -p $(SCX_BUILD)
	$(SBY) -f --prefix $(SCX_BUILD)/fv dv/scx/ldr_scx.sby
