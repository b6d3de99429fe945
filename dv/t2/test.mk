# Tier-2 unit testbench: four channels at 512-cycle frames, each with its own controller model.
T2_TB_BUILD := $(BUILD)/t2
T2_TB_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
T2_TB_RTL := $(T2_TB_IFS) rtl/ldr_sram.sv -f rtl/ldr_t2.f $(wildcard rtl/chk/ldr_t2_chk.sv)
T2_TB_SRC := dv/common/ldr_tb_lpddr5_pkg.sv dv/common/ldr_tb_lpddr5.sv dv/t2/ldr_t2_model_pkg.sv \
  dv/t2/tb_t2.sv
T2_TB_DEPS := rtl/ldr_pkg.sv rtl/ldr_t2_pkg.sv $(wildcard rtl/ldr_*_if.sv rtl/ldr_t2*.sv rtl/ldr_t2.f \
  rtl/chk/ldr_t2_chk.sv) $(T2_TB_SRC)
# The C++ of four units is large and the cases are short, so it is compiled at -O0, which
# takes about 2 minutes on 2 cores where -Os takes 9.
T2_TB_VFLAGS := --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --top-module tb_t2 \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0
T2_TB_RUN := +verilator+rand+reset+2

# test case:seed, all at T2FetchSlots 256, PwbLeaveSlots 304 and a 240-cycle controller
T2_TB_CASES := fill:1 leave_time:2 snoop:3 fault_late:4 fault_corrupt:5 fault_lost_write:6 \
  fault_error:7 fault_stall:8 fault_slow_fill:9 pwb_full:10 wb_drop:11 restart:12 restart_cancel:14 core_reset:13 \
  random:21 random:22 random:23
# Known failures, case:seed, each with its reason in the test plan. A listed case that passes
# fails the target.
T2_TB_KNOWN :=

TESTS += test-t2
LINT += lint-t2-tb

.PHONY: test-t2 lint-t2-tb

$(T2_TB_BUILD)/Vtb_t2: $(T2_TB_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(T2_TB_VFLAGS) --Mdir $(@D) $(T2_TB_RTL) $(T2_TB_SRC) \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# The cases run NPROC at a time, and their results are printed in list order.
test-t2: $(T2_TB_BUILD)/Vtb_t2
	@printf '%s\n' $(T2_TB_CASES) | xargs -P $(NPROC) -I{} bash -c 'c={}; n=$${c%%:*}; s=$${c##*:}; \
	  $(T2_TB_BUILD)/Vtb_t2 +test=$$n +seed=$$s +verilator+seed+$$s $(T2_TB_RUN) \
	    $(call COV_FILE,$(T2_TB_BUILD)/$${n}_$$s.dat) > $(T2_TB_BUILD)/$${n}_$$s.log 2>&1 || true'
	@bad=0; for c in $(T2_TB_CASES); do \
	  name=$${c%%:*}; s=$${c##*:}; log=$(T2_TB_BUILD)/$${name}_$$s.log; \
	  known=0; for k in $(T2_TB_KNOWN); do [ "$$k" = "$$c" ] && known=1; done; \
	  if grep -q '^PASS' $$log; then \
	    if [ $$known = 1 ]; then echo "UNEXPECTED PASS $$name seed $$s: listed in T2_TB_KNOWN"; bad=1; \
	    else grep -h '^PASS' $$log; fi; \
	  elif [ $$known = 1 ]; then echo "KNOWN FAIL $$name seed $$s"; \
	  else grep -h '^ERROR' $$log | head -6; echo "FAIL $$name seed $$s"; bad=1; fi; \
	  grep -h '^COVER' $$log; \
	done; [ $$bad = 0 ]

lint-t2-tb:
	$(VLINT) --top-module tb_t2 $(T2_TB_RTL) $(T2_TB_SRC)
	$(SLANG) -q --top tb_t2 $(T2_TB_RTL) $(T2_TB_SRC)
