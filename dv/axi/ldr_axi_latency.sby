[tasks]
latency
turnover
lemmas
rules

[options]
latency: mode prove
latency: depth 2
turnover: mode cover
turnover: depth 40
lemmas: mode prove
lemmas: depth 2
rules: mode bmc
rules: depth 36
multiclock off

[engines]
latency: smtbmc bitwuzla
turnover: smtbmc yices
lemmas: smtbmc bitwuzla
rules: abc bmc3

[script]
# The harness sizes by default, the package sizes for lemmas and rules.
latency: read_slang -DFORMAL --top ldr_axi_fv ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_axi_if.sv ldr_shreq_if.sv ldr_res_if.sv ldr_gf_pkg.sv ldr_enc.sv ldr_axi_pkg.sv ldr_slot_if.sv ldr_axi_rd.sv ldr_axi_wr.sv ldr_axi.sv ldr_axi_chk.sv ldr_axi_wrap.sv ldr_axi_fv.sv
turnover: read_slang -DFORMAL --top ldr_axi_fv ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_axi_if.sv ldr_shreq_if.sv ldr_res_if.sv ldr_gf_pkg.sv ldr_enc.sv ldr_axi_pkg.sv ldr_slot_if.sv ldr_axi_rd.sv ldr_axi_wr.sv ldr_axi.sv ldr_axi_chk.sv ldr_axi_wrap.sv ldr_axi_fv.sv
lemmas: read_slang -DFORMAL -G RbufBeats=48 -G BurstSlots=8 -G MaxBurstBeats=16 -G ResultDelay=30 --top ldr_axi_fv ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_axi_if.sv ldr_shreq_if.sv ldr_res_if.sv ldr_gf_pkg.sv ldr_enc.sv ldr_axi_pkg.sv ldr_slot_if.sv ldr_axi_rd.sv ldr_axi_wr.sv ldr_axi.sv ldr_axi_chk.sv ldr_axi_wrap.sv ldr_axi_fv.sv
rules: read_slang -DFORMAL -G RbufBeats=48 -G BurstSlots=8 -G MaxBurstBeats=16 -G ResultDelay=30 --top ldr_axi_fv ldr_pkg.sv ldr_time_if.sv ldr_sched_if.sv ldr_axi_if.sv ldr_shreq_if.sv ldr_res_if.sv ldr_gf_pkg.sv ldr_enc.sv ldr_axi_pkg.sv ldr_slot_if.sv ldr_axi_rd.sv ldr_axi_wr.sv ldr_axi.sv ldr_axi_chk.sv ldr_axi_wrap.sv ldr_axi_fv.sv
prep -top ldr_axi_fv
# RMW pushes are left free, which covers any write traffic as the read front end sees it.
cutpoint w:u_wrap.u_axi.u_wr.rmw_push w:u_wrap.u_axi.u_wr.rmw_index_o w:u_wrap.u_axi.u_wr.rmw_addr_o
chformal -assert -remove c:*a_word_unique c:*a_rmw_count c:*a_quiet c:*a_hold c:*a_push_hold c:*a_reset_quiet c:*a_flush_clean
turnover: chformal -assert -remove
lemmas: chformal -assert -remove c:*a_slot c:*a_result_match c:*a_burst_rule c:*a_flush_quiet c:*a_pipe c:*a_arrival c:*a_on_time c:*a_latency
rules: chformal -assert -remove c:*a_list c:*a_lookahead c:*a_pipe c:*a_arrival c:*a_due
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
rtl/ldr_slot_if.sv
rtl/ldr_axi_rd.sv
rtl/ldr_axi_wr.sv
rtl/ldr_axi.sv
rtl/chk/ldr_axi_chk.sv
dv/axi/ldr_axi_wrap.sv
dv/axi/ldr_axi_fv.sv
