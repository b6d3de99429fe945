rtl/ldr_gf_pkg.sv
rtl/ldr_enc.sv
rtl/ldr_dec.sv
