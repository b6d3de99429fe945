`verilator_config
// The arbiter takes only the table size and word type of the AXI package.
lint_off -rule UNUSEDPARAM -file "*/ldr_axi_pkg.sv"
