rtl/ldr_link_pkg.sv
rtl/ldr_sync_bit.sv
rtl/ldr_sync_half.sv
rtl/ldr_sync_gray.sv
rtl/ldr_link_ebuf.sv
rtl/ldr_link_rx.sv
rtl/ldr_link.sv
