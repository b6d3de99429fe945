`verilator_config
// The decoder reads only the active flag of the time base, and the wrapper drives the rest.
lint_off -rule UNUSEDSIGNAL -file "*/ldr_time_if.sv"
