module ldr_cover_scrub
  import ldr_pkg::*;
#(
    parameter int unsigned WordsLog2 = 12
) (
    input logic                 clk,
    input logic                 rd_valid,
    input logic [WordAddrW-1:0] rd_addr,
    input logic                 wr_valid,
    input logic                 wr_ready
);

  // COVER POINTS
  scrub_last_word : cover property (@(posedge clk) rd_valid && rd_addr[WordsLog2-1:0] == '1);
  scrub_write_back : cover property (@(posedge clk) wr_valid && wr_ready);

endmodule
