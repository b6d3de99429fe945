[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top ldr_frame_skew_fv ldr_pkg.sv ldr_frame_pkg.sv ldr_frame_slack.sv ldr_frame_skew_fv.sv
prep -top ldr_frame_skew_fv

[files]
rtl/ldr_pkg.sv
rtl/ldr_frame_pkg.sv
rtl/ldr_frame_slack.sv
dv/frame/ldr_frame_skew_fv.sv
