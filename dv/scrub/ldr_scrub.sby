[tasks]
bmc

[options]
mode bmc
depth 14
multiclock off

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top ldr_scrub_fv ldr_pkg.sv ldr_gf_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_regcfg_if.sv ldr_res_if.sv ldr_shreq_if.sv ldr_rebuild_if.sv ldr_enc.sv ldr_scrub_wb.sv ldr_scrub.sv ldr_scrub_chk.sv ldr_scrub_wrap.sv ldr_scrub_fv.sv
prep -top ldr_scrub_fv
opt_clean
memory
opt -fast

[files]
rtl/ldr_pkg.sv
rtl/ldr_gf_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_sched_if.sv
rtl/ldr_regcfg_if.sv
rtl/ldr_res_if.sv
rtl/ldr_shreq_if.sv
rtl/ldr_rebuild_if.sv
rtl/ldr_enc.sv
rtl/ldr_scrub_wb.sv
rtl/ldr_scrub.sv
rtl/chk/ldr_scrub_chk.sv
dv/scrub/ldr_scrub_wrap.sv
dv/scrub/ldr_scrub_fv.sv
