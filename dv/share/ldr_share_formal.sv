// Proof harness of ldr_share with two-bit shares and the upper address bits tied off.
module ldr_share_formal
  import ldr_pkg::*;
#(
    parameter  int unsigned WordsLog2 = 4,
    localparam int unsigned NumPorts  = 3,
    localparam int unsigned DataBits  = 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     active_i,
    input  slot_kind_e                               req_kind_i,
    input  logic       [NumPorts-1:0]                rd_valid_i,
    input  logic       [NumPorts-1:0][WordsLog2-1:0] rd_word_i,
    output logic       [NumPorts-1:0][   StampW-1:0] rd_stamp_o,
    input  logic       [NumPorts-1:0]                wr_valid_i,
    output logic       [NumPorts-1:0]                wr_ready_o,
    input  logic       [NumPorts-1:0][WordsLog2-1:0] wr_word_i,
    input  logic       [NumPorts-1:0][ DataBits-1:0] wr_data_i,
    input  logic       [NumPorts-1:0]                wr_writeback_i,
    input  logic       [NumPorts-1:0][   StampW-1:0] wr_stamp_i,
    output logic                                     share_valid_o,
    output logic       [DataBits-1:0]                share_data_o,
    output logic                                     init_busy_o
);

  // The queue and array move every share bit alike, so two bits show any mix-up.
  logic [NumPorts-1:0][WordAddrW-1:0] rd_addr;
  logic [NumPorts-1:0][WordAddrW-1:0] wr_addr;
  logic [NumPorts-1:0][   ShareW-1:0] wr_share;
  logic [  ShareW-1:0]                share_data;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign rd_addr[p]  = WordAddrW'(rd_word_i[p]);
    assign wr_addr[p]  = WordAddrW'(wr_word_i[p]);
    assign wr_share[p] = ShareW'(wr_data_i[p]);
  end

  assign share_data_o = share_data[DataBits-1:0];

  ldr_share_wrap #(
      .WordsLog2(WordsLog2)
  ) u_wrap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .active_i      (active_i),
      .req_kind_i    (req_kind_i),
      .rd_valid_i    (rd_valid_i),
      .rd_addr_i     (rd_addr),
      .rd_stamp_o    (rd_stamp_o),
      .wr_valid_i    (wr_valid_i),
      .wr_ready_o    (wr_ready_o),
      .wr_addr_i     (wr_addr),
      .wr_share_i    (wr_share),
      .wr_writeback_i(wr_writeback_i),
      .wr_stamp_i    (wr_stamp_i),
      .share_valid_o (share_valid_o),
      .share_data_o  (share_data),
      .init_busy_o   (init_busy_o)
  );

  logic unused_share;
  assign unused_share = ^share_data[ShareW-1:DataBits];

endmodule
