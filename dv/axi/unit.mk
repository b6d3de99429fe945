# AXI front end: unit tests and the read latency proof.
AXI_BUILD := $(BUILD)/axi
AXI_IFS := $(filter-out -f rtl/ldr_units.f rtl/ldr_top.sv,$(shell cat rtl/ldr.f))
AXI_RTL := $(AXI_IFS) -f rtl/ldr_codec.f -f rtl/ldr_axi.f rtl/chk/ldr_axi_chk.sv
AXI_TB := dv/axi/ldr_axi_wrap.sv dv/axi/ldr_axi_tb.sv
AXI_TESTS := axi_order axi_long axi_uncorr axi_reset axi_flush axi_credit axi_rule axi_wr_backpressure axi_stream
AXI_RANDOM_SEEDS := 1 2 3 4
AXI_RUN := +verilator+rand+reset+2 +table=dv/tests/cases/rs_enc_table.hex

TESTS += test-axi
FORMAL += formal-axi
LINT += lint-axi

.PHONY: test-axi formal-axi formal-axi-prove formal-axi-full lint-axi

$(AXI_BUILD)/sim/Vldr_axi_tb: rtl/ldr_pkg.sv $(wildcard rtl/ldr_axi*.sv) rtl/chk/ldr_axi_chk.sv $(AXI_TB) rtl/ldr_enc.sv
	@mkdir -p $(AXI_BUILD)/sim
	$(VERILATOR) --binary --timing --assert -j $(VJOBS) -O2 $(VCOV) --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --Mdir $(AXI_BUILD)/sim --top-module ldr_axi_tb \
	  $(AXI_RTL) $(AXI_TB) > $(AXI_BUILD)/sim/build.log 2>&1 || (tail -40 $(AXI_BUILD)/sim/build.log; exit 1)

test-axi: $(AXI_BUILD)/sim/Vldr_axi_tb
	@set -e; n=0; for t in $(AXI_TESTS); do n=$$((n + 1)); \
	  $(AXI_BUILD)/sim/Vldr_axi_tb +test=$$t +seed=$$n +verilator+seed+$$n $(AXI_RUN) $(call COV_FILE,$(AXI_BUILD)/$$t.dat) > $(AXI_BUILD)/$$t.log 2>&1 \
	    || (tail -5 $(AXI_BUILD)/$$t.log; exit 1); grep -h '^PASS' $(AXI_BUILD)/$$t.log; done
	@set -e; for s in $(AXI_RANDOM_SEEDS); do \
	  $(AXI_BUILD)/sim/Vldr_axi_tb +test=axi_random +seed=$$s +verilator+seed+$$s $(AXI_RUN) $(call COV_FILE,$(AXI_BUILD)/random_$$s.dat) > $(AXI_BUILD)/random_$$s.log 2>&1 \
	    || (tail -5 $(AXI_BUILD)/random_$$s.log; exit 1); grep -h '^PASS' $(AXI_BUILD)/random_$$s.log; done

lint-axi:
	$(VLINT) --top-module ldr_axi_wrap $(AXI_RTL) dv/axi/ldr_axi_wrap.sv
	$(SLANG) -q --top ldr_axi_wrap $(AXI_RTL) dv/axi/ldr_axi_wrap.sv
	@mkdir -p $(AXI_BUILD)
	$(YOSYS) -q -l $(AXI_BUILD)/paths.log -p 'read_slang --top ldr_axi_wrap $(AXI_IFS) -f rtl/ldr_codec.f -f rtl/ldr_axi.f dv/axi/ldr_axi_wrap.sv; script dv/axi/ldr_axi_paths.ys'

formal-axi:
	@mkdir -p $(AXI_BUILD)
	$(SBY) -f -d $(AXI_BUILD)/latency dv/axi/ldr_axi_latency.sby latency
	$(SBY) -f -d $(AXI_BUILD)/turnover dv/axi/ldr_axi_latency.sby turnover

# The same proofs at the package sizes run far longer than CI allows, so they are kept out
# of FORMAL.
formal-axi-prove:
	@mkdir -p $(AXI_BUILD)
	$(SBY) -f -d $(AXI_BUILD)/lemmas dv/axi/ldr_axi_latency.sby lemmas

formal-axi-full:
	@mkdir -p $(AXI_BUILD)
	$(SBY) -f -d $(AXI_BUILD)/rules dv/axi/ldr_axi_latency.sby rules
