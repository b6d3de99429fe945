`verilator_config
coverage_off -file "dv/*"
coverage_off -file "rtl/chk/*"
coverage_on -file "dv/cover/*"
