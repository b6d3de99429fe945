// Behavioural SerDes link for testbenches: fixed latency, recovered clock and bit slip.
module ldr_phy_model
  import ldr_pkg::*;
#(
    parameter int unsigned Latency = 12,
    parameter bit ExactPhase = 1'b0  // see RECOVERED CLOCK
) (
    input  logic             tx_clk_i,
    input  logic [FlitW-1:0] tx_data_i,
    output logic             rx_clk_o,
    output logic             rx_valid_o,
    output logic [FlitW-1:0] rx_data_o
);

  timeunit 1ps / 1fs;

  localparam int unsigned HistDepth = 64;
  localparam int unsigned RelockCycles = 6;
  localparam realtime HoldTime = 5.0;  // data changes this long after the recovered edge

  // STATE
  logic [FlitW-1:0] history[HistDepth];  // history[0] is the newest sample
  realtime phase = 0.0;
  int unsigned rotation = 0;
  int unsigned extra_delay = 0;
  int unsigned relock_left = 0;
  bit dropping = 1'b0;
  logic [FlitW-1:0] flip_mask = '0;
  bit flip_pending = 1'b0;
  logic [PayloadW-1:0] tamper_mask = '0;
  bit tamper_pending = 1'b0;
  int unsigned flips_done = 0;
  int unsigned tampers_done = 0;
  logic [FlitW-1:0] last_fault_flit = '0;  // flit as sent, before the last fault of any kind
  int slip = 0;  // flits the line is behind after repeats and drops
  bit repeat_pending = 1'b0;
  bit drop_pending = 1'b0;
  int unsigned repeats_done = 0;
  int unsigned drops_done = 0;

  initial begin
    rx_clk_o   = 1'b0;
    rx_valid_o = 1'b0;
    rx_data_o  = '0;
    foreach (history[i]) history[i] = '0;
  end

  // CONTROL TASKS
  // A rotation of -1 draws one at random. The receiver sees a few invalid words first.
  task automatic relock(input int rotation_request);
    if (rotation_request < 0) begin
      rotation = $urandom_range(FlitW - 1, 0);
    end else begin
      rotation = rotation_request % FlitW;
    end
    relock_left = RelockCycles;
  endtask

  // Offset of the recovered clock behind tx_clk_i, in picoseconds. Change it while the
  // link is dropped or relocking, because a step can merge or split a recovered cycle.
  task automatic set_phase(input realtime offset);
    phase = offset;
  endtask

  task automatic set_drop(input bit on);
    dropping = on;
  endtask

  task automatic flip_bits(input logic [FlitW-1:0] mask);
    flip_mask = mask;
    flip_pending = 1'b1;
  endtask

  task automatic tamper_payload(input logic [PayloadW-1:0] mask);
    tamper_mask = tamper_mask ^ mask;
    tamper_pending = 1'b1;
  endtask

  task automatic set_extra_delay(input int cycles);
    extra_delay = cycles;
  endtask

  // The next data flit to enter the line is sent twice, or skipped, with its CRC intact.
  // The line then stays one flit later or earlier.
  task automatic repeat_flit();
    repeat_pending = 1'b1;
  endtask

  task automatic drop_flit();
    drop_pending = 1'b1;
  endtask

  // RECOVERED CLOCK
  // The simulator may take the right-hand side of a delayed nonblocking assignment when the
  // delay ends, and a delay of more than half a period would then show the level of the
  // next tx edge. With ExactPhase such an edge is scheduled from that next edge, as its
  // opposite level.
  realtime last_edge = -1.0;

  always @(tx_clk_i) begin
    realtime half;
    half = last_edge < 0.0 ? 0.0 : $realtime - last_edge;
    last_edge = $realtime;
    if (!ExactPhase || half == 0.0 || phase < half) rx_clk_o <= #(phase) tx_clk_i;
    else rx_clk_o <= #(phase - half) !tx_clk_i;
  end

  // SERIAL STREAM
  // The word shown in tx cycle c carries the flit sampled in cycle c - Latency, slipped by
  // the rotation so that its last bits share the word with the start of the next flit.
  always @(posedge tx_clk_i) begin
    int unsigned current;
    int unsigned next;
    logic [2*FlitW-1:0] pair;
    logic [FlitW-1:0] word;
    bit valid;

    for (int i = HistDepth - 1; i > 0; i--) begin
      history[i] = history[i-1];
    end
    history[0] = tx_data_i;

    current = 32'(int'(Latency) - 1 + int'(extra_delay) + slip);
    next = current - 1;

    // faults enter with the flit that starts to appear on the line
    if (flip_pending) begin
      last_fault_flit = history[next];
      history[next] = history[next] ^ flip_mask;
      flip_pending = 1'b0;
      flips_done++;
    end
    if (tamper_pending && is_data_flit(history[next])) begin
      last_fault_flit = history[next];
      history[next] ^= {tamper_mask, crc8(tamper_mask)};
      tamper_pending = 1'b0;
      tamper_mask = '0;
      tampers_done++;
    end

    // repeat and drop
    if (repeat_pending && is_data_flit(history[current])) begin
      last_fault_flit = history[current];
      next = current;
      slip++;
      repeat_pending = 1'b0;
      repeats_done++;
    end else if (drop_pending && is_data_flit(history[next])) begin
      last_fault_flit = history[next];
      next = current - 2;
      slip--;
      drop_pending = 1'b0;
      drops_done++;
    end

    pair  = {history[current], history[next]};
    word  = pair[2*FlitW-1-rotation-:FlitW];
    valid = 1'b1;

    if (dropping || relock_left != 0) begin
      word  = {$urandom(), 8'($urandom())};
      valid = 1'b0;
      if (relock_left != 0) relock_left--;
    end

    rx_valid_o <= #(phase + HoldTime) valid;
    rx_data_o  <= #(phase + HoldTime) word;
  end

endmodule
