// Single-port share SRAM with a one-cycle read and a parallel row clear.
module ldr_sram #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 32,
    parameter int unsigned MacroRows = 2048,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic             clear_i,  // zero the addressed row of every macro
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned Groups = (Depth + MacroRows - 1) / MacroRows;

  if (Groups > 1 && Depth != Groups * MacroRows) begin : gen_bad_depth
    $error("ldr_sram: Depth must be a multiple of MacroRows");
  end

`ifndef LDR_ASAP7

  // BEHAVIORAL MODEL
  localparam int unsigned GroupRows = (Depth < MacroRows) ? Depth : MacroRows;
  localparam int unsigned GroupRowW = $clog2(GroupRows);

  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        mem[AddrW'(g*GroupRows)|AddrW'(addr_i[GroupRowW-1:0])] <= '0;
      end
    end else if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`else

  // ASAP7 MACRO ARRAY
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroAddrW = 11;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  if (MacroRows != 2 ** MacroAddrW || Width > MacroWidth) begin : gen_bad_shape
    $error("ldr_sram: shape does not fit fakeram7_2048x39");
  end

  logic [    GroupW-1:0] group;
  logic [MacroAddrW-1:0] row;
  logic [MacroWidth-1:0] macro_wdata;
  logic [MacroWidth-1:0] macro_rdata                                             [Groups];
  logic [    Groups-1:0] select_q;  // group of the last read, for the output mux

  if (Groups > 1) begin : gen_groups
    assign group = addr_i[AddrW-1:MacroAddrW];
    assign row   = addr_i[MacroAddrW-1:0];
  end else begin : gen_one_group
    assign group = '0;
    assign row   = MacroAddrW'(addr_i);
  end

  // Spare macro bits are written as zero.
  assign macro_wdata = clear_i ? '0 : MacroWidth'(wdata_i);

  for (genvar g = 0; g < Groups; g++) begin : gen_macro
    logic ce;

    assign ce = clear_i | (en_i & (group == GroupW'(g)));

    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (ce),
        .we_in  (clear_i | we_i),
        .addr_in(row),
        .wd_in  (macro_wdata),
        .rd_out (macro_rdata[g])
    );
  end

  // Row-group select, registered with the read
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i && !clear_i) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        select_q[g] <= (group == GroupW'(g));
      end
    end
  end

  // Output mux
  always_comb begin
    rdata_o = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      rdata_o = rdata_o | ({Width{select_q[g]}} & macro_rdata[g][Width-1:0]);
    end
  end

  if (Width < MacroWidth) begin : gen_spare
    logic unused_spare;
    always_comb begin
      unused_spare = 1'b0;
      for (int unsigned g = 0; g < Groups; g++) begin
        unused_spare = unused_spare ^ (^macro_rdata[g][MacroWidth-1:Width]);
      end
    end
  end

`endif

endmodule
