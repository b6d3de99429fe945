# Tier-2 unit: standalone lint at full and test sizes. The testbench is in test.mk.
T2_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
T2_RTL := $(T2_IFS) rtl/ldr_sram.sv -f rtl/ldr_t2.f
T2_SMALL := -GT2WordsLog2=12 -GT2FetchSlots=256 -GPwbLeaveSlots=304

LINT += lint-t2

.PHONY: lint-t2

lint-t2:
	$(VLINT) --top-module ldr_t2_lint $(T2_RTL) rtl/chk/ldr_t2_chk.sv dv/t2/ldr_t2_lint.sv
	$(VLINT) --top-module ldr_t2_lint $(T2_SMALL) $(T2_RTL) rtl/chk/ldr_t2_chk.sv \
	  dv/t2/ldr_t2_lint.sv
	$(VLINT) --top-module ldr_t2_lint -DLDR_ASAP7 $(T2_RTL) syn/fakeram7_2048x39.sv \
	  rtl/chk/ldr_t2_chk.sv dv/t2/ldr_t2_lint.sv
	$(SLANG) -q --top ldr_t2_lint $(T2_RTL) rtl/chk/ldr_t2_chk.sv dv/t2/ldr_t2_lint.sv
	$(SLANG) -q --top ldr_t2_lint -G T2WordsLog2=12 -G T2FetchSlots=256 -G PwbLeaveSlots=304 \
	  $(T2_RTL) rtl/chk/ldr_t2_chk.sv dv/t2/ldr_t2_lint.sv

include dv/t2/test.mk
