// Per-bank share write queues with ordered insertion, head drain and read forwarding.
module ldr_share_wq
  import ldr_pkg::*;
#(
    parameter int unsigned BankW = 2,
    parameter int unsigned RowW = 8,
    parameter int unsigned Depth = 8,
    parameter int unsigned NumPorts = 3,
    localparam int unsigned NumBanks = 2 ** BankW,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // PUSH, PORT 0 OLDEST
    input  logic [NumPorts-1:0]             push_i,
    input  logic [NumPorts-1:0][ BankW-1:0] push_bank_i,
    input  logic [NumPorts-1:0][  RowW-1:0] push_row_i,
    input  logic [NumPorts-1:0][ShareW-1:0] push_share_i,
    output logic                            space_o,       // room for a push on every port

    // DRAIN
    input  logic [NumBanks-1:0]             busy_i,        // bank read in this cycle
    output logic [NumBanks-1:0]             drain_o,
    output logic [NumBanks-1:0][  RowW-1:0] drain_row_o,
    output logic [NumBanks-1:0][ShareW-1:0] drain_share_o,

    // FORWARD
    input  logic [ BankW-1:0] look_bank_i,
    input  logic [  RowW-1:0] look_row_i,
    output logic              look_hit_o,
    output logic [ShareW-1:0] look_share_o
);

  // QUEUE STATE
  logic [NumBanks-1:0][CountW-1:0] count_q;
  logic [NumBanks-1:0][ Depth-1:0] fresh_q;  // pushed in the previous slot
  logic [    RowW-1:0]             row_q                                   [NumBanks][Depth];
  logic [  ShareW-1:0]             share_q                                 [NumBanks][Depth];

  // LANDING ORDER
  // A push lands behind every older port pushing to the same bank in this slot.
  logic [NumPorts-1:0][CountW-1:0] offset;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      offset[p] = '0;
      for (int unsigned q = 0; q < p; q++) begin
        if (push_i[q] && push_bank_i[q] == push_bank_i[p]) begin
          offset[p] = offset[p] + 1'b1;
        end
      end
    end
  end

  // SPACE
  always_comb begin
    space_o = 1'b1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (count_q[b] > CountW'(Depth - NumPorts)) begin
        space_o = 1'b0;
      end
    end
  end

  // BANK QUEUES
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic [CountW-1:0] base;
    logic [CountW-1:0] pushes;
    logic [ Depth-1:0] load;
    logic [  RowW-1:0] load_row  [Depth];
    logic [ShareW-1:0] load_share[Depth];

    assign drain_o[b] = active_i & (count_q[b] != '0) & ~busy_i[b];
    assign drain_row_o[b] = row_q[b][0];
    assign drain_share_o[b] = share_q[b][0];
    assign base = count_q[b] - CountW'(drain_o[b]);

    always_comb begin
      pushes = '0;
      load   = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        load_row[i]   = row_q[b][i];
        load_share[i] = share_q[b][i];
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (push_i[p] && push_bank_i[p] == BankW'(b)) begin
          pushes = pushes + 1'b1;
          for (int unsigned i = 0; i < Depth; i++) begin
            if (base + offset[p] == CountW'(i)) begin
              load[i]       = 1'b1;
              load_row[i]   = push_row_i[p];
              load_share[i] = push_share_i[p];
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_q[b] <= '0;
        fresh_q[b] <= '0;
      end else if (active_i) begin
        count_q[b] <= base + pushes;
        fresh_q[b] <= load;
      end
    end

    // Entries move one place toward the head on a drain.
    always_ff @(posedge clk_i) begin
      if (active_i) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          if (load[i]) begin
            row_q[b][i]   <= load_row[i];
            share_q[b][i] <= load_share[i];
          end else if (drain_o[b] && i + 1 < Depth) begin
            row_q[b][i]   <= row_q[b][(i+1)%Depth];
            share_q[b][i] <= share_q[b][(i+1)%Depth];
          end
        end
      end
    end
  end

  // FORWARD LOOKUP
  // Entries pushed in the previous slot belong after the read and are skipped.
  always_comb begin
    look_hit_o   = 1'b0;
    look_share_o = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (CountW'(i) < count_q[look_bank_i] && !fresh_q[look_bank_i][i] &&
          row_q[look_bank_i][i] == look_row_i) begin
        look_hit_o   = 1'b1;
        look_share_o = share_q[look_bank_i][i];
      end
    end
  end

endmodule
