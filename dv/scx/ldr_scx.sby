[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ldr_scx_fv ldr_pkg.sv ldr_scx_vote.sv ldr_scx_fv.sv
prep -top ldr_scx_fv

[files]
rtl/ldr_pkg.sv
rtl/ldr_scx_vote.sv
dv/scx/ldr_scx_fv.sv
