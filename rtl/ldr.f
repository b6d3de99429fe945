rtl/ldr_pkg.sv
rtl/ldr_t2_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_sched_if.sv
rtl/ldr_cfg_if.sv
rtl/ldr_axi_if.sv
rtl/ldr_shreq_if.sv
rtl/ldr_shrd_if.sv
rtl/ldr_dec_if.sv
rtl/ldr_res_if.sv
rtl/ldr_cmd_if.sv
rtl/ldr_xtx_if.sv
rtl/ldr_xrx_if.sv
rtl/ldr_marker_if.sv
rtl/ldr_linkstat_if.sv
rtl/ldr_axis_if.sv
rtl/ldr_apb_if.sv
rtl/ldr_agree_if.sv
rtl/ldr_local_if.sv
rtl/ldr_regcfg_if.sv
rtl/ldr_fstat_if.sv
rtl/ldr_sstat_if.sv
rtl/ldr_rebuild_if.sv
rtl/ldr_t2slot_if.sv
rtl/ldr_t2push_if.sv
rtl/ldr_t2fetch_if.sv
rtl/ldr_t2land_if.sv
rtl/ldr_t2stat_if.sv
rtl/ldr_t2ctl_if.sv
-f rtl/ldr_units.f
rtl/ldr_top.sv
