[tasks]
latency
prove

[options]
latency: mode bmc
latency: depth 35
prove: mode prove
multiclock off

[engines]
latency: abc bmc3
prove: abc pdr

[script]
read_slang -DFORMAL --top ldr_axi_fv ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_axi_if.sv ldr_shreq_if.sv ldr_res_if.sv ldr_gf_pkg.sv ldr_enc.sv ldr_axi_pkg.sv ldr_axi_rd.sv ldr_axi_wr.sv ldr_axi.sv ldr_axi_chk.sv ldr_axi_wrap.sv ldr_axi_fv.sv
prep -top ldr_axi_fv
# The RMW queue seen by the read front end is left free, which covers any write traffic.
cutpoint w:u_wrap.u_axi.u_wr.rmw_valid_o w:u_wrap.u_axi.u_wr.rmw_multi_o w:u_wrap.u_axi.u_wr.rmw_index_o w:u_wrap.u_axi.u_wr.rmw_addr_o
chformal -assert -remove c:*a_word_unique c:*a_rmw_count c:*a_quiet c:*a_hold c:*a_reset_quiet
opt_clean
memory
opt -fast
async2sync

[files]
rtl/ldr_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_sched_if.sv
rtl/ldr_axi_if.sv
rtl/ldr_shreq_if.sv
rtl/ldr_res_if.sv
rtl/ldr_gf_pkg.sv
rtl/ldr_enc.sv
rtl/ldr_axi_pkg.sv
rtl/ldr_axi_rd.sv
rtl/ldr_axi_wr.sv
rtl/ldr_axi.sv
rtl/chk/ldr_axi_chk.sv
dv/axi/ldr_axi_wrap.sv
dv/axi/ldr_axi_fv.sv
