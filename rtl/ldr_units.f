-f rtl/ldr_codec.f
-f rtl/ldr_share.f
-f rtl/ldr_axi.f
-f rtl/ldr_arb.f
-f rtl/ldr_link.f
-f rtl/ldr_xsched.f
-f rtl/ldr_frame.f
-f rtl/ldr_scx.f
-f rtl/ldr_fault.f
-f rtl/ldr_scrub.f
-f rtl/ldr_regs.f
-f rtl/ldr_t2.f
