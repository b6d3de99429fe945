[tasks]
locked512
locked4096

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
locked512: read_slang -G FrameCycles=512 --top ldr_frame_rtl_fv ldr_pkg.sv ldr_cfg_if.sv ldr_marker_if.sv ldr_time_if.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_rx.sv ldr_frame_coarse.sv ldr_frame.sv ldr_frame_rtl_fv.sv
locked4096: read_slang -G FrameCycles=4096 --top ldr_frame_rtl_fv ldr_pkg.sv ldr_cfg_if.sv ldr_marker_if.sv ldr_time_if.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_rx.sv ldr_frame_coarse.sv ldr_frame.sv ldr_frame_rtl_fv.sv
prep -top ldr_frame_rtl_fv

[files]
rtl/ldr_pkg.sv
rtl/ldr_cfg_if.sv
rtl/ldr_marker_if.sv
rtl/ldr_time_if.sv
rtl/ldr_frame_pkg.sv
rtl/ldr_frame_slack.sv
rtl/ldr_frame_rx.sv
rtl/ldr_frame_coarse.sv
rtl/ldr_frame.sv
dv/frame/ldr_frame_rtl_fv.sv
