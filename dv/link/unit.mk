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
	$(VERILATOR) --binary --timing --assert -j 3 $(VFLAGS) --sched-zero-delay -Wno-DECLFILENAME \
		-Wno-TIMESCALEMOD --top-module ldr_link_tb --Mdir $(LINK_BUILD)/obj \
		-o ../Vldr_link_tb $(LINK_RTL) $(LINK_TB) > $(LINK_BUILD)/build.log 2>&1 \
		|| (cat $(LINK_BUILD)/build.log; exit 1)

test-link: $(LINK_BUILD)/Vldr_link_tb
	$(LINK_RUN) +verilator+seed+11 +scenario=traffic
	$(LINK_RUN) +verilator+seed+12 +scenario=latency
	$(LINK_RUN) +verilator+seed+13 +scenario=margin_ahead
	$(LINK_RUN) +verilator+seed+14 +scenario=margin_behind
	$(LINK_RUN) +verilator+seed+15 +scenario=marker_gap
	$(LINK_RUN) +verilator+seed+16 +scenario=control_loss
	$(LINK_RUN) +verilator+seed+17 +scenario=short_reset
	$(LINK_RUN) +verilator+seed+18 +scenario=payloads
	$(LINK_RUN) +verilator+seed+19 +scenario=slack_run

lint-link:
	$(VLINT) --top-module ldr_link_lint $(LINK_RTL) dv/link/ldr_link_lint.sv
	$(SLANG) -q --top ldr_link_lint $(LINK_RTL) dv/link/ldr_link_lint.sv

# Receive-side invariants, unbounded (abc pdr).
FORMAL += formal-link
.PHONY: formal-link
formal-link:
	@mkdir -p $(LINK_BUILD)
	$(SBY) -f -d $(LINK_BUILD)/formal_rx dv/link/formal/ldr_link_rx.sby
