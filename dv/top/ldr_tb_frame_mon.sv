// Logs the markers and beacons that one channel launches on its link 0.
`timescale 1ps / 1fs

module ldr_tb_frame_mon
  import ldr_pkg::*;
  import ldr_tb_pkg::*;
#(
    parameter int unsigned Chan = 0
) (
    input logic             clk_i,
    input logic [FlitW-1:0] flit_i
);

  ctrl_payload_t payload;

  always @(posedge clk_i) begin
    payload = flit_i[FlitW-1-:PayloadW];
    if (flit_i == make_flit(flit_i[FlitW-1-:PayloadW], 1'b1) &&
        (payload.kind == CtrlMarker || payload.kind == CtrlBeacon)) begin
      mark_log[Chan].push_back('{
          t: $realtime,
          cc: -1,
          kind: payload.kind,
          frame: payload.frame,
          state: payload.state,
          subframe: payload.subframe
      });
    end
  end

endmodule
