// Window of recent processor writes that decides whether a write-back is stale.
module ldr_share_drop
  import ldr_pkg::*;
#(
    parameter int unsigned WordW = 10,
    parameter int unsigned WindowLog2 = 6,
    parameter int unsigned NumChecks = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic [StampW-1:0] stamp_i,

    // PROCESSOR PUSH IN THIS SLOT
    input logic             write_i,
    input logic [WordW-1:0] write_word_i,

    // WRITE-BACKS IN THIS SLOT
    input  logic [NumChecks-1:0][ WordW-1:0] check_word_i,
    input  logic [NumChecks-1:0][StampW-1:0] check_stamp_i,
    output logic [NumChecks-1:0]             drop_o
);

  localparam int unsigned Window = 2 ** WindowLog2;

  if (StampW <= WindowLog2) begin : gen_bad_window
    $error("ldr_share_drop: the stamp must be wider than the window index");
  end

  // HISTORY
  // Entry e holds the processor push of the last slot whose stamp ends in e.
  logic [WindowLog2-1:0] now_index;
  logic [    Window-1:0] written_q;
  logic [     WordW-1:0] word_q    [Window];

  assign now_index = stamp_i[WindowLog2-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (active_i) begin
      written_q[now_index] <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_i) begin
      word_q[now_index] <= write_word_i;
    end
  end

  // STALE CHECK
  // Entry ages run from 1 to Window-1 slots. The entry of age 0 is the slot a whole
  // window back, which is outside the window and about to be overwritten.
  logic [Window-1:0][WindowLog2-1:0] entry_age;

  always_comb begin
    for (int unsigned e = 0; e < Window; e++) begin
      entry_age[e] = now_index - WindowLog2'(e);
    end
  end

  for (genvar c = 0; c < NumChecks; c++) begin : gen_check
    logic [StampW-1:0] age;
    logic              in_window;
    logic [Window-1:0] hit;

    assign age = stamp_i - check_stamp_i[c];
    assign in_window = (age < StampW'(Window));

    always_comb begin
      for (int unsigned e = 0; e < Window; e++) begin
        hit[e] = written_q[e] && entry_age[e] != '0 && StampW'(entry_age[e]) <= age &&
                 word_q[e] == check_word_i[c];
      end
    end

    assign drop_o[c] = ~in_window | (|hit) | (write_i & (write_word_i == check_word_i[c]));
  end

endmodule
