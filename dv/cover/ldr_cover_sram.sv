module ldr_cover_sram #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 32,
    parameter int unsigned MacroRows = 2048,
    parameter int unsigned WatchCycles = 512,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input logic             clk,
    input logic             en,
    input logic             we,
    input logic             clear,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] wdata,
    input logic [Width-1:0] stored  // array word at addr
);

  localparam int unsigned Groups = (Depth + MacroRows - 1) / MacroRows;
  localparam int unsigned GroupRows = (Depth < MacroRows) ? Depth : MacroRows;
  localparam int unsigned GroupRowW = $clog2(GroupRows);

  // SHADOW OF THE DESIGN'S WRITES
  // Only the design writes the shadow, so a row that differs from it was changed through
  // the backdoor, which is how the testbench corrupts a share.
  logic [Width-1:0] shadow[Depth];
  bit known[Depth];

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        shadow[AddrW'(g*GroupRows)|AddrW'(addr[GroupRowW-1:0])] <= '0;
        known[AddrW'(g*GroupRows)|AddrW'(addr[GroupRowW-1:0])] <= 1'b1;
      end
    end else if (en && we) begin
      shadow[addr] <= wdata;
      known[addr] <= 1'b1;
    end
  end

  // CORRUPTED ROW READ, THEN LEFT ALONE
  logic corrupt_read;
  logic [AddrW-1:0] watch_row;
  bit watching;
  int watch_cycles;

  assign corrupt_read = en && !we && !clear && known[addr] && (stored != shadow[addr]);

  always_ff @(posedge clk) begin
    if (!watching && corrupt_read) begin
      watching <= 1'b1;
      watch_row <= addr;
      watch_cycles <= 0;
    end else if (watching) begin
      watch_cycles <= watch_cycles + 1;
      if (clear || (en && we && addr == watch_row) || watch_cycles == int'(WatchCycles)) begin
        watching <= 1'b0;
      end
    end
  end

  // A row still corrupted 512 cycles after its read was not repaired by the read path.
  corruption_after_read : cover property (@(posedge clk)
      watching && watch_cycles == int'(WatchCycles) && !clear && !(en && we && addr == watch_row));

endmodule
