rtl/ldr_sram.sv
rtl/ldr_share_wq.sv
rtl/ldr_share_drop.sv
rtl/ldr_share.sv
