# Group arbiter: unit tests against modelled groups, lint, the ready path check and the proof.
ARB_BUILD := $(BUILD)/arb
ARB_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
ARB_RTL := $(ARB_IFS) rtl/ldr_axi_pkg.sv rtl/ldr_slot_if.sv -f rtl/ldr_arb.f
ARB_TB := dv/arb/ldr_arb_group.sv dv/arb/ldr_arb_tb.sv
ARB_TESTS := arb_random arb_stream arb_hazard arb_full_queue
ARB_GROUPS := 2 3
ARB_SEEDS := 1 2

TESTS += test-arb
FORMAL += formal-arb
LINT += lint-arb

.PHONY: test-arb formal-arb lint-arb

$(ARB_BUILD)/g%/Vldr_arb_tb: rtl/ldr_pkg.sv rtl/ldr_axi_pkg.sv $(wildcard rtl/ldr_*_if.sv) rtl/ldr_arb.sv \
  rtl/chk/ldr_arb_chk.sv $(ARB_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --Mdir $(@D) --top-module ldr_arb_tb -GGroups=$* \
	  $(ARB_RTL) rtl/chk/ldr_arb_chk.sv $(ARB_TB) > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

test-arb: $(foreach g,$(ARB_GROUPS),$(ARB_BUILD)/g$(g)/Vldr_arb_tb)
	@set -e; for g in $(ARB_GROUPS); do for t in $(ARB_TESTS); do for s in $(ARB_SEEDS); do \
	  log=$(ARB_BUILD)/g$$g/$${t}_$$s.log; \
	  $(ARB_BUILD)/g$$g/Vldr_arb_tb +test=$$t +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
	    $(call COV_FILE,$${log%.log}.dat) > $$log 2>&1 || (tail -5 $$log; exit 1); \
	  grep -q '^PASS' $$log || (tail -8 $$log; exit 1); \
	  echo "$$(grep -h '^PASS' $$log) groups $$g seed $$s"; \
	done; done; done

lint-arb:
	$(VLINT) --top-module ldr_arb_wrap dv/arb/ldr_arb_lint.vlt $(ARB_RTL) dv/arb/ldr_arb_wrap.sv
	$(VLINT) --top-module ldr_arb_wrap -GGroups=1 dv/arb/ldr_arb_lint.vlt $(ARB_RTL) dv/arb/ldr_arb_wrap.sv
	$(SLANG) -q --top ldr_arb_wrap $(ARB_RTL) dv/arb/ldr_arb_wrap.sv
	@mkdir -p $(ARB_BUILD)
	$(YOSYS) -q -l $(ARB_BUILD)/paths.log -p 'read_slang --top ldr_top -G Groups=3 -G WordsLog2=12 -G FrameCycles=512 -f $(TOP_F); script dv/arb/ldr_arb_paths.ys'

formal-arb:
	@mkdir -p $(ARB_BUILD)
	$(SBY) -f -d $(ARB_BUILD)/prove dv/arb/ldr_arb.sby
