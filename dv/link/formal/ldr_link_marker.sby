[tasks]
delay
reach

[options]
delay: mode bmc
reach: mode cover
depth 24

[engines]
delay: abc bmc3
reach: smtbmc yices

[script]
read_slang -G FrameCycles=16 -G PhyLatency=2 --top ldr_link_marker_formal ldr_pkg.sv ldr_frame_pkg.sv ldr_time_if.sv ldr_xtx_if.sv ldr_xrx_if.sv ldr_marker_if.sv ldr_linkstat_if.sv ldr_link_pkg.sv ldr_sync_bit.sv ldr_sync_half.sv ldr_sync_gray.sv ldr_link_ebuf.sv ldr_link_rx.sv ldr_link.sv ldr_link_marker_formal.sv
proc
setparam -set CLK_POLARITY 1 t:$dff
prep -top ldr_link_marker_formal

[files]
rtl/ldr_pkg.sv
rtl/ldr_frame_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_xtx_if.sv
rtl/ldr_xrx_if.sv
rtl/ldr_marker_if.sv
rtl/ldr_linkstat_if.sv
rtl/ldr_link_pkg.sv
rtl/ldr_sync_bit.sv
rtl/ldr_sync_half.sv
rtl/ldr_sync_gray.sv
rtl/ldr_link_ebuf.sv
rtl/ldr_link_rx.sv
rtl/ldr_link.sv
dv/link/formal/ldr_link_marker_formal.sv
