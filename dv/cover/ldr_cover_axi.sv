module ldr_cover_axi
  import ldr_pkg::*;
#(
    parameter int unsigned WordsLog2 = 12
) (
    input logic                clk,
    input logic                ce,
    input logic                rst,
    input logic [AxiAddrW-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         1:0] awburst,
    input logic                awvalid,
    input logic                awready,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic                bvalid,
    input logic                bready,
    input logic [AxiAddrW-1:0] araddr,
    input logic                arvalid,
    input logic                arready,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  localparam int unsigned Words = 2 ** WordsLog2;

  // HANDSHAKES
  logic aw_fire, w_fire, b_fire, ar_fire, r_fire;

  assign aw_fire = ce && awvalid && awready;
  assign w_fire = ce && wvalid && wready;
  assign b_fire = ce && bvalid && bready;
  assign ar_fire = ce && arvalid && arready;
  assign r_fire = ce && rvalid && rready;

  // OPEN WRITES
  int aw_open, wlast_open;
  bit w_in_burst;
  bit r_in_burst;
  bit written[Words];
  logic aw_legal;
  logic [WordsLog2-1:0] aw_word, ar_word;

  assign aw_legal = (awburst == 2'b01) && (awlen < 8'd16) &&
      ({1'b0, awaddr[11:0]} + ((13'(awlen) + 13'd1) << 3) <= 13'd4096);
  assign aw_word = awaddr[3+:WordsLog2];
  assign ar_word = araddr[3+:WordsLog2];

  // A read's window holds a single value when no write is open at its AR handshake and
  // no W beat is accepted before its first beat. The queue keeps that flag per read,
  // oldest first, since reads answer in order.
  bit exact_queue[$];
  logic exact_head;

  assign exact_head = (exact_queue.size() > 0) && exact_queue[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_open <= 0;
      wlast_open <= 0;
      w_in_burst <= 1'b0;
      r_in_burst <= 1'b0;
      exact_queue.delete();
    end else begin
      aw_open <= aw_open + int'(aw_fire) - int'(b_fire);
      wlast_open <= wlast_open + int'(w_fire && wlast) - int'(b_fire);
      if (w_fire) w_in_burst <= !wlast;
      if (r_fire) r_in_burst <= !rlast;

      if (aw_fire && aw_legal) begin
        for (int beat = 0; beat <= int'(awlen); beat++) begin
          written[WordsLog2'(int'(aw_word) + beat)] <= 1'b1;
        end
      end

      if (w_fire) begin
        foreach (exact_queue[i]) exact_queue[i] = 1'b0;
      end
      if (r_fire && !r_in_burst && exact_queue.size() > 0) void'(exact_queue.pop_front());
      if (ar_fire) begin
        exact_queue.push_back(aw_open == 0 && wlast_open == 0 && !w_in_burst && !aw_fire &&
                              !w_fire && written[ar_word]);
      end
    end
  end

  // COVER POINTS
  r_backpressure : cover property (@(posedge clk) !rst && ce && rvalid && !rready);
  b_backpressure : cover property (@(posedge clk) !rst && ce && bvalid && !bready);
  first_beat_held : cover property (@(posedge clk) !rst && ce && rvalid && !rready && !r_in_burst);
  exact_read : cover property (@(posedge clk) !rst && r_fire && !r_in_burst && exact_head);

endmodule
