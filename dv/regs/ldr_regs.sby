[tasks]
apb

[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ldr_regs_fv ldr_pkg.sv ldr_time_if.sv ldr_apb_if.sv ldr_agree_if.sv ldr_fstat_if.sv ldr_sstat_if.sv ldr_regcfg_if.sv ldr_regs.sv ldr_regs_chk.sv ldr_regs_wrap.sv ldr_regs_fv.sv
prep -top ldr_regs_fv

[files]
rtl/ldr_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_apb_if.sv
rtl/ldr_agree_if.sv
rtl/ldr_fstat_if.sv
rtl/ldr_sstat_if.sv
rtl/ldr_regcfg_if.sv
rtl/ldr_regs.sv
rtl/chk/ldr_regs_chk.sv
dv/regs/ldr_regs_wrap.sv
dv/regs/ldr_regs_fv.sv
