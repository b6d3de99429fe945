rtl/ldr_scx_vote.sv
rtl/ldr_scx_stream.sv
rtl/ldr_scx.sv
