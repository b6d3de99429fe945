rtl/ldr_t2_rd.sv
rtl/ldr_t2_wr.sv
rtl/ldr_t2.sv
