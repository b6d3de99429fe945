// Elastic-buffer array, written on the receive clock and read on the core clock.
module ldr_link_ebuf
  import ldr_link_pkg::*;
(
    input logic                        wr_clk_i,
    input logic                        wr_en_i,
    input logic        [EbufAddrW-1:0] wr_addr_i,
    input ebuf_entry_t                 wr_entry_i,

    input  logic        [EbufAddrW-1:0] rd_addr_i,
    output ebuf_entry_t                 rd_entry_o
);

  // Entries hold data only and have no reset. A receive reset must never disturb an
  // entry that the core may be reading, and the core never trusts an entry that the
  // written count does not cover.
  ebuf_entry_t entry_q[EbufDepth];

  always_ff @(posedge wr_clk_i) begin
    if (wr_en_i) begin
      entry_q[wr_addr_i] <= wr_entry_i;
    end
  end

  // Asynchronous read, constrained as a CDC exception into the core registers.
  assign rd_entry_o = entry_q[rd_addr_i];

endmodule
