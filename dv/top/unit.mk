TESTS += test-top

TOP_TB_SRC := dv/top/ldr_tb_pkg.sv dv/common/ldr_phy_model.sv dv/top/ldr_tb_clock.sv \
  dv/top/ldr_tb_frame_mon.sv dv/top/ldr_tb_link_probe.sv dv/top/ldr_tb_axi_bfm.sv \
  dv/top/ldr_tb_axis_bfm.sv dv/top/ldr_tb_apb_bfm.sv dv/top/ldr_tb_fault_pkg.sv dv/top/ldr_tb_top.sv
TOP_TB_DEPS := $(TOP_TB_SRC) $(wildcard dv/top/*.svh rtl/*.sv rtl/*.f rtl/chk/*.sv)
# Loops are not unrolled, because every test task is inlined into one function and unrolled
# channel loops inside it make that function too large to compile in reasonable time.
TOP_TB_FLAGS := --binary --timing --assert -j 3 -O2 --unroll-count 1 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Idv/top --top-module ldr_tb_top -GWordsLog2=12

# One build per frame length, since FrameCycles is a parameter of ldr_top.
$(BUILD)/top/frame%/ldr_tb_top: $(TOP_TB_DEPS)
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(TOP_TB_FLAGS) -GFrameCycles=$* --Mdir $(BUILD)/top/frame$* -o ldr_tb_top \
	  -f $(TOP_F) -f rtl/ldr_chk.f $(TOP_TB_SRC) > $(BUILD)/top/build$*.log 2>&1 || \
	  { tail -40 $(BUILD)/top/build$*.log; exit 1; }

.PHONY: test-top
test-top: $(BUILD)/top/frame512/ldr_tb_top $(BUILD)/top/frame4096/ldr_tb_top
	$(PYTHON) dv/scripts/ldr_top_tests.py --build $(BUILD)/top --known dv/top/known_failures.txt
