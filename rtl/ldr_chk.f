rtl/chk/ldr_codec_chk.sv
rtl/chk/ldr_share_chk.sv
rtl/chk/ldr_axi_chk.sv
rtl/chk/ldr_link_chk.sv
rtl/chk/ldr_xsched_chk.sv
rtl/chk/ldr_frame_chk.sv
rtl/chk/ldr_scx_chk.sv
rtl/chk/ldr_fault_chk.sv
rtl/chk/ldr_scrub_chk.sv
rtl/chk/ldr_regs_chk.sv
rtl/chk/ldr_arb_chk.sv
rtl/chk/ldr_t2_chk.sv
