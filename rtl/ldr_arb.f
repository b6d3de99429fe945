rtl/ldr_arb.sv
