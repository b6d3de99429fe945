TESTS += test-top test-top-groups

TOP_TB_SRC := dv/top/ldr_tb_pkg.sv dv/common/ldr_phy_model.sv dv/top/ldr_tb_clock.sv \
  dv/top/ldr_tb_frame_mon.sv dv/top/ldr_tb_link_probe.sv dv/top/ldr_tb_axi_bfm.sv \
  dv/top/ldr_tb_axis_bfm.sv dv/top/ldr_tb_apb_bfm.sv dv/top/ldr_tb_fault_pkg.sv dv/top/ldr_tb_top.sv
TOP_TB_DEPS := $(TOP_TB_SRC) $(wildcard dv/top/*.svh rtl/*.sv rtl/*.f rtl/chk/*.sv dv/cover/*)
TOP_TB_COVER := $(if $(COVERAGE),dv/cover/ldr_cover_axi.sv dv/cover/ldr_cover_scrub.sv \
  dv/cover/ldr_cover_sram.sv dv/cover/ldr_cover_bind.sv)
# Verilator groups the generated files into one compile unit per job, so the top-level
# build, which gates the tests, gets half the cores.
TOP_JOBS := $(shell echo $$(( $(NPROC) > 1 ? $(NPROC) / 2 : 1 )))
# Loops are not unrolled, because every test task is inlined into one function and unrolled
# channel loops inside it make that function too large to compile in reasonable time.
TOP_TB_FLAGS := --main --exe --timing --assert -j $(TOP_JOBS) -O2 $(VCOV) --unroll-count 1 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Idv/top --top-module ldr_tb_top -GWordsLog2=12

# The root file holds the test sequencer, one coroutine of about 190,000 lines, which
# takes over ten minutes at -Os. It runs once per test step, so it is compiled at -O0
# (under a minute) without the precompiled header, which must match the -Os flags of the
# other files. The RTL and the bus models keep -Os.
TOP_TB_ROOT := Vldr_tb_top___024root__0
TOP_TB_MAKE = $(MAKE) --no-print-directory -C $(BUILD)/top/$(1) -f Vldr_tb_top.mk

# Build folder, then the parameters of the build.
define TOP_TB_BUILD
	@mkdir -p $(BUILD)/top
	{ $(VERILATOR) $(TOP_TB_FLAGS) $(2) --Mdir $(BUILD)/top/$(1) -o ldr_tb_top \
	    -f $(TOP_F) -f rtl/ldr_chk.f $(TOP_TB_SRC) $(TOP_TB_COVER) && \
	  $(call TOP_TB_MAKE,$(1)) Vldr_tb_top__pch.h.fast.gch && \
	  $(call TOP_TB_MAKE,$(1)) OPT_FAST=-O0 VK_PCH_I_FAST= $(TOP_TB_ROOT).o && \
	  $(call TOP_TB_MAKE,$(1)) ldr_tb_top; } > $(BUILD)/top/build-$(1).log 2>&1 || \
	  { tail -40 $(BUILD)/top/build-$(1).log; exit 1; }
endef

# One build per frame length, since FrameCycles is a parameter of ldr_top.
$(BUILD)/top/frame%/ldr_tb_top: $(TOP_TB_DEPS)
	$(call TOP_TB_BUILD,frame$*,-GFrameCycles=$*)

# Processing groups, in folders named groupsG_frameF. The three-group build at 4,096-cycle
# frames serves only the throughput figure, so it stays out of CI to keep a 2-core run
# within its time.
TOP_GROUPS_BUILDS := groups3_frame512 groups2_frame512
TOP_GROUPS_FULL_BUILDS := groups3_frame4096
$(BUILD)/top/groups%/ldr_tb_top: $(TOP_TB_DEPS)
	$(call TOP_TB_BUILD,groups$*,-GGroups=$(word 1,$(subst _frame, ,$*)) \
	  -GFrameCycles=$(word 2,$(subst _frame, ,$*)))

.PHONY: test-top test-top-groups test-top-groups-full
test-top: $(BUILD)/top/frame512/ldr_tb_top $(BUILD)/top/frame4096/ldr_tb_top
	$(PYTHON) dv/scripts/ldr_top_tests.py --build $(BUILD)/top --known dv/top/known_failures.txt --jobs $(NPROC) \
	  --builds frame512 frame4096

test-top-groups: $(foreach b,$(TOP_GROUPS_BUILDS),$(BUILD)/top/$(b)/ldr_tb_top)
	$(PYTHON) dv/scripts/ldr_top_tests.py --build $(BUILD)/top --known dv/top/known_failures.txt --jobs $(NPROC) \
	  --builds $(TOP_GROUPS_BUILDS)

test-top-groups-full: $(foreach b,$(TOP_GROUPS_FULL_BUILDS),$(BUILD)/top/$(b)/ldr_tb_top)
	$(PYTHON) dv/scripts/ldr_top_tests.py --build $(BUILD)/top --known dv/top/known_failures.txt --jobs $(NPROC) \
	  --builds $(TOP_GROUPS_FULL_BUILDS)
