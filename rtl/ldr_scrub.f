rtl/ldr_scrub_wb.sv
rtl/ldr_scrub.sv
