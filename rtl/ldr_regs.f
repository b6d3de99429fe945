rtl/ldr_regs.sv
