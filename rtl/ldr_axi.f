rtl/ldr_axi_pkg.sv
rtl/ldr_slot_if.sv
rtl/ldr_axi_rd.sv
rtl/ldr_axi_wr.sv
rtl/ldr_axi.sv
