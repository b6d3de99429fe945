yosys read_slang -f rtl/ldr.f --top ldr_top
yosys hierarchy -check -top ldr_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -noinit
yosys tee -o $::env(LDR_ELAB_DIR)/stat.txt stat -top ldr_top
