[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top ldr_share_formal ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_shreq_if.sv ldr_shrd_if.sv ldr_sram.sv ldr_share_wq.sv ldr_share_drop.sv ldr_share.sv ldr_share_chk.sv ldr_share_wrap.sv ldr_share_formal.sv
prep -top ldr_share_formal
async2sync

[files]
rtl/ldr_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_sched_if.sv
rtl/ldr_shreq_if.sv
rtl/ldr_shrd_if.sv
rtl/ldr_sram.sv
rtl/ldr_share_wq.sv
rtl/ldr_share_drop.sv
rtl/ldr_share.sv
rtl/chk/ldr_share_chk.sv
dv/share/ldr_share_wrap.sv
dv/share/ldr_share_formal.sv
