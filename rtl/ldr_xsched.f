rtl/ldr_xsched.sv
