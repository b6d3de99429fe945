yosys -import
read_slang -f rtl/ldr.f --top ldr_top
hierarchy -check -top ldr_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
stat -top ldr_top
