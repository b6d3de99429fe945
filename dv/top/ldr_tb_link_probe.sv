// Finds the flit boundary of one receive port by CRC and counts good flits.
`timescale 1ps / 1fs

module ldr_tb_link_probe
  import ldr_pkg::*;
  import ldr_tb_pkg::*;
(
    input logic             rx_clk_i,
    input logic             rx_valid_i,
    input logic [FlitW-1:0] rx_data_i
);

  logic [FlitW-1:0] previous;
  int shift = -1;
  int misses = 0;
  longint good_data = 0;
  longint good_ctrl = 0;
  longint beacons = 0;
  longint markers = 0;

  function automatic bit flit_ok(input logic [FlitW-1:0] flit);
    return is_data_flit(flit) || flit == make_flit(flit[FlitW-1-:PayloadW], 1'b1);
  endfunction

  always @(posedge rx_clk_i) begin
    logic [2*FlitW-1:0] pair;
    logic [FlitW-1:0] flit;
    pair = {previous, rx_data_i};
    if (rx_valid_i) begin
      if (shift >= 0 && flit_ok(pair[2*FlitW-1-shift-:FlitW])) begin
        flit = pair[2*FlitW-1-shift-:FlitW];
        misses = 0;
        if (flit == make_flit(flit[FlitW-1-:PayloadW], 1'b1)) begin
          good_ctrl++;
          if (flit[FlitW-1-:4] == CtrlBeacon) beacons++;
          if (flit[FlitW-1-:4] == CtrlMarker) markers++;
        end else begin
          good_data++;
        end
      end else if (++misses > 4) begin
        shift = -1;
        for (int s = 0; s < FlitW; s++) begin
          if (shift < 0 && flit_ok(pair[2*FlitW-1-s-:FlitW]) && pair[2*FlitW-1-s-:FlitW] != '0) shift = s;
        end
      end
    end
    previous = rx_data_i;
  end

endmodule
