[tasks]
release
lookahead

[options]
mode prove
depth 30

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ldr_xsched_fv ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_cfg_if.sv ldr_shrd_if.sv ldr_dec_if.sv ldr_cmd_if.sv ldr_xtx_if.sv ldr_xrx_if.sv ldr_xsched.sv ldr_xsched_chk.sv ldr_xsched_wrap.sv ldr_xsched_fv.sv
prep -top ldr_xsched_fv
release: chformal -assert -remove */*.a_counts */*.a_lookahead
lookahead: chformal -assert -remove */*.a_counts */*.a_release */*.a_rd_en */*.a_dec */*.a_dec_valid */*.a_cmd */*.a_hold

[files]
rtl/ldr_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_sched_if.sv
rtl/ldr_cfg_if.sv
rtl/ldr_shrd_if.sv
rtl/ldr_dec_if.sv
rtl/ldr_cmd_if.sv
rtl/ldr_xtx_if.sv
rtl/ldr_xrx_if.sv
rtl/ldr_xsched.sv
rtl/chk/ldr_xsched_chk.sv
dv/xsched/ldr_xsched_wrap.sv
dv/xsched/ldr_xsched_fv.sv
