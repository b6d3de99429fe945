# Link unit: two nodes back to back through PHY models.
LINK_BUILD := $(BUILD)/link
LINK_RTL := rtl/ldr_pkg.sv rtl/ldr_time_if.sv rtl/ldr_xtx_if.sv rtl/ldr_xrx_if.sv \
	rtl/ldr_marker_if.sv rtl/ldr_linkstat_if.sv -f rtl/ldr_link.f
LINK_TB := rtl/chk/ldr_link_chk.sv dv/common/ldr_phy_model.sv dv/link/ldr_link_tb_pkg.sv \
	dv/link/ldr_link_tb_node.sv dv/link/ldr_link_tb.sv
LINK_RUN := $(LINK_BUILD)/Vldr_link_tb +verilator+rand+reset+2

TESTS += test-link
LINT += lint-link

.PHONY: test-link lint-link
$(LINK_BUILD)/Vldr_link_tb: $(LINK_TB) rtl/ldr_link.f $(shell sed 's/^-f //' rtl/ldr_link.f 2>/dev/null)
	@mkdir -p $(LINK_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(VJOBS) $(VFLAGS) $(VCOV) --sched-zero-delay -Wno-DECLFILENAME \
		-Wno-TIMESCALEMOD --top-module ldr_link_tb --Mdir $(LINK_BUILD)/obj \
		-o ../Vldr_link_tb $(LINK_RTL) $(LINK_TB) > $(LINK_BUILD)/build.log 2>&1 \
		|| (cat $(LINK_BUILD)/build.log; exit 1)

test-link: $(LINK_BUILD)/Vldr_link_tb
	python3 dv/link/flit_cosets.py
	$(LINK_RUN) +verilator+seed+11 +scenario=traffic $(call COV_FILE,$(LINK_BUILD)/traffic.dat)
	$(LINK_RUN) +verilator+seed+12 +scenario=latency $(call COV_FILE,$(LINK_BUILD)/latency.dat)
	$(LINK_RUN) +verilator+seed+13 +scenario=margin_ahead $(call COV_FILE,$(LINK_BUILD)/margin_ahead.dat)
	$(LINK_RUN) +verilator+seed+14 +scenario=margin_behind $(call COV_FILE,$(LINK_BUILD)/margin_behind.dat)
	$(LINK_RUN) +verilator+seed+15 +scenario=marker_gap $(call COV_FILE,$(LINK_BUILD)/marker_gap.dat)
	$(LINK_RUN) +verilator+seed+16 +scenario=control_loss $(call COV_FILE,$(LINK_BUILD)/control_loss.dat)
	$(LINK_RUN) +verilator+seed+17 +scenario=short_reset $(call COV_FILE,$(LINK_BUILD)/short_reset.dat)
	$(LINK_RUN) +verilator+seed+18 +scenario=payloads $(call COV_FILE,$(LINK_BUILD)/payloads.dat)
	$(LINK_RUN) +verilator+seed+19 +scenario=slack_run $(call COV_FILE,$(LINK_BUILD)/slack_run.dat)
	$(LINK_RUN) +verilator+seed+20 +scenario=slip $(call COV_FILE,$(LINK_BUILD)/slip.dat)

lint-link:
	$(VLINT) --top-module ldr_link_lint $(LINK_RTL) dv/link/ldr_link_lint.sv
	$(SLANG) -q --top ldr_link_lint $(LINK_RTL) dv/link/ldr_link_lint.sv

# Receive-side invariants, unbounded (abc pdr).
FORMAL += formal-link
.PHONY: formal-link
formal-link:
	@mkdir -p $(LINK_BUILD)
	$(SBY) -f -d $(LINK_BUILD)/formal_rx dv/link/formal/ldr_link_rx.sby
