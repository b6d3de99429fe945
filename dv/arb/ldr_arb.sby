[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang -DFORMAL --top ldr_arb_fv ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_shreq_if.sv ldr_axi_pkg.sv ldr_slot_if.sv ldr_arb.sv ldr_arb_chk.sv ldr_arb_group.sv ldr_arb_fv.sv
prep -top ldr_arb_fv
async2sync

[files]
rtl/ldr_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_sched_if.sv
rtl/ldr_shreq_if.sv
rtl/ldr_axi_pkg.sv
rtl/ldr_slot_if.sv
rtl/ldr_arb.sv
rtl/chk/ldr_arb_chk.sv
dv/arb/ldr_arb_group.sv
dv/arb/ldr_arb_fv.sv
