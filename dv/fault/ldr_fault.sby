[tasks]
same
checks

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top ldr_fault_fv ldr_pkg.sv ldr_time_if.sv ldr_res_if.sv ldr_shreq_if.sv ldr_linkstat_if.sv ldr_agree_if.sv ldr_regcfg_if.sv ldr_local_if.sv ldr_fstat_if.sv ldr_rebuild_if.sv ldr_fault_cap.sv ldr_fault.sv ldr_fault_chk.sv ldr_fault_wrap.sv ldr_fault_fv.sv
prep -top ldr_fault_fv
same: chformal -assert -remove */*.a_events */*.a_run */*.a_edge */*.a_joined */*.a_start */*.a_count
checks: chformal -assert -remove ldr_fault_fv/a_same_status

[files]
rtl/ldr_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_res_if.sv
rtl/ldr_shreq_if.sv
rtl/ldr_linkstat_if.sv
rtl/ldr_agree_if.sv
rtl/ldr_regcfg_if.sv
rtl/ldr_local_if.sv
rtl/ldr_fstat_if.sv
rtl/ldr_rebuild_if.sv
rtl/ldr_fault_cap.sv
rtl/ldr_fault.sv
rtl/chk/ldr_fault_chk.sv
dv/fault/ldr_fault_wrap.sv
dv/fault/ldr_fault_fv.sv
