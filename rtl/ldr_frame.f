rtl/ldr_frame_pkg.sv
rtl/ldr_frame_slack.sv
rtl/ldr_frame_rx.sv
rtl/ldr_frame_coarse.sv
rtl/ldr_frame.sv
