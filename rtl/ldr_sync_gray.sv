// Gray-coded counter crossing from a source clock to a destination clock.
module ldr_sync_gray #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Stages = 2
) (
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic [Width-1:0] src_count_i,  // next count, published from the next source edge
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic [Width-1:0] dst_count_o
);

  logic [Width-1:0] src_gray_q;
  logic [Width-1:0] dst_gray;
  logic [Width-1:0] dst_count;

  // SOURCE REGISTER
  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_gray_q <= '0;
    end else begin
      src_gray_q <= src_count_i ^ (src_count_i >> 1);
    end
  end

  // DESTINATION STAGES
  for (genvar b = 0; b < Width; b++) begin : g_bit
    ldr_sync_bit #(
        .Stages(Stages)
    ) u_sync (
        .clk_i (dst_clk_i),
        .rst_ni(dst_rst_ni),
        .data_i(src_gray_q[b]),
        .data_o(dst_gray[b])
    );
  end

  // GRAY TO BINARY
  always_comb begin
    dst_count[Width-1] = dst_gray[Width-1];
    for (int b = Width - 2; b >= 0; b--) begin
      dst_count[b] = dst_count[b+1] ^ dst_gray[b];
    end
  end

  assign dst_count_o = dst_count;

endmodule
