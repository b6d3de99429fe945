rtl/ldr_fault_cap.sv
rtl/ldr_fault.sv
