// Banked share array with a forwarding write queue and fixed-slot read arbitration.
module ldr_share
  import ldr_pkg::*;
#(
    parameter int unsigned WordsLog2 = WordAddrW
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              flush_i,     // restart, one active cycle in slot 0, for the checker
    /* verilator lint_on UNUSEDSIGNAL */
           ldr_time_if.dst    tbase,
           ldr_sched_if.dst   sched,
           ldr_shreq_if.share proc,
           ldr_shreq_if.share scrub,
           ldr_shreq_if.share rebuild,
           ldr_shrd_if.share  rd,
    output logic              init_busy_o
);

  localparam int unsigned BankW = 2;
  localparam int unsigned NumBanks = 2 ** BankW;
  localparam int unsigned RowW = WordsLog2 - BankW;
  localparam int unsigned BankRows = 2 ** RowW;
  localparam int unsigned MacroRows = 2048;
  localparam int unsigned ClearRows = (BankRows < MacroRows) ? BankRows : MacroRows;
  localparam int unsigned ClearW = $clog2(ClearRows);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned WindowLog2 = 6;
  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortProc = 0;
  localparam int unsigned PortScrub = 1;
  localparam int unsigned PortRebuild = 2;

  if (WordsLog2 < BankW + 1 || WordsLog2 > WordAddrW) begin : gen_bad_size
    $error("ldr_share: WordsLog2 out of range");
  end

  // REQUESTER PORTS
  logic [NumPorts-1:0]                wr_valid;
  logic [NumPorts-1:0]                wr_writeback;
  logic [NumPorts-1:0][WordAddrW-1:0] wr_addr;
  logic [NumPorts-1:0][   ShareW-1:0] wr_share;
  logic [NumPorts-1:0][   StampW-1:0] wr_stamp;
  logic [NumPorts-1:0][WordsLog2-1:0] wr_word;
  logic [NumPorts-1:0][    BankW-1:0] wr_bank;
  logic [NumPorts-1:0][     RowW-1:0] wr_row;
  logic                               wr_ready;

  assign wr_valid[PortProc] = proc.wr_valid;
  assign wr_valid[PortScrub] = scrub.wr_valid;
  assign wr_valid[PortRebuild] = rebuild.wr_valid;
  assign wr_writeback[PortProc] = proc.wr_writeback;
  assign wr_writeback[PortScrub] = scrub.wr_writeback;
  assign wr_writeback[PortRebuild] = rebuild.wr_writeback;
  assign wr_addr[PortProc] = proc.wr_addr;
  assign wr_addr[PortScrub] = scrub.wr_addr;
  assign wr_addr[PortRebuild] = rebuild.wr_addr;
  assign wr_share[PortProc] = proc.wr_share;
  assign wr_share[PortScrub] = scrub.wr_share;
  assign wr_share[PortRebuild] = rebuild.wr_share;
  assign wr_stamp[PortProc] = proc.wr_stamp;
  assign wr_stamp[PortScrub] = scrub.wr_stamp;
  assign wr_stamp[PortRebuild] = rebuild.wr_stamp;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign wr_word[p] = wr_addr[p][WordsLog2-1:0];
    assign wr_bank[p] = wr_word[p][BankW-1:0];
    assign wr_row[p]  = wr_word[p][WordsLog2-1:BankW];
  end

  assign proc.wr_ready = wr_ready;
  assign scrub.wr_ready = wr_ready;
  assign rebuild.wr_ready = wr_ready;

  // SHARE STAMP
  logic [StampW-1:0] stamp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else if (tbase.active) begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  assign proc.rd_stamp = stamp_q;
  assign scrub.rd_stamp = stamp_q;
  assign rebuild.rd_stamp = stamp_q;

  // RESET ZEROING PASS
  // The pass runs on every cycle, slack included, because the cluster is held in reset.
  logic              init_busy_q;
  logic [ClearW-1:0] clear_row_q;
  logic              clear;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      clear_row_q <= '0;
    end else if (init_busy_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == ClearW'(ClearRows - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign clear = init_busy_q & rst_ni;
  assign init_busy_o = init_busy_q | ~rst_ni;

  // READ REQUEST
  logic                 req_valid;
  logic [WordAddrW-1:0] req_addr;
  logic                 req_fire;

  always_comb begin
    req_valid = 1'b0;
    req_addr  = proc.rd_addr;
    unique case (sched.req_kind)
      SlotProc: begin
        req_valid = proc.rd_valid;
        req_addr  = proc.rd_addr;
      end
      SlotScrub: begin
        req_valid = scrub.rd_valid;
        req_addr  = scrub.rd_addr;
      end
      SlotRebuild: begin
        req_valid = rebuild.rd_valid;
        req_addr  = rebuild.rd_addr;
      end
      default: begin
        req_valid = 1'b0;
      end
    endcase
  end

  assign req_fire = tbase.active & ~init_busy_q & req_valid;

  // WRITE PUSH
  logic                queue_space;
  logic [NumPorts-1:0] push_fire;
  logic [NumPorts-1:0] push_keep;
  logic [         1:0] drop;

  assign wr_ready  = rst_ni & ~init_busy_q & queue_space;
  assign push_fire = wr_valid & {NumPorts{wr_ready & tbase.active}};

  ldr_share_drop #(
      .WordW     (WordsLog2),
      .WindowLog2(WindowLog2),
      .NumChecks (2)
  ) u_drop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (tbase.active),
      .stamp_i      (stamp_q),
      .write_i      (push_fire[PortProc]),
      .write_word_i (wr_word[PortProc]),
      .check_word_i ({wr_word[PortRebuild], wr_word[PortScrub]}),
      .check_stamp_i({wr_stamp[PortRebuild], wr_stamp[PortScrub]}),
      .drop_o       (drop)
  );

  // The processor port never carries a write-back, so its flag is not used.
  assign push_keep[PortProc] = push_fire[PortProc];
  assign push_keep[PortScrub] = push_fire[PortScrub] & ~(wr_writeback[PortScrub] & drop[0]);
  assign push_keep[PortRebuild] = push_fire[PortRebuild] & ~(wr_writeback[PortRebuild] & drop[1]);

  // READ PIPELINE REGISTERS
  logic                            rd1_valid_q;
  logic [   BankW-1:0]             rd1_bank_q;
  logic [    RowW-1:0]             rd1_row_q;
  logic                            rd2_valid_q;
  logic [   BankW-1:0]             rd2_bank_q;
  logic                            rd2_hit_q;
  logic [  ShareW-1:0]             rd2_share_q;
  logic                            rd3_valid_q;
  logic [   BankW-1:0]             rd3_bank_q;
  logic                            rd3_hit_q;
  logic [  ShareW-1:0]             rd3_share_q;
  logic [NumBanks-1:0][ShareW-1:0] bank_share_q;
  logic                            out_valid_q;
  logic [  ShareW-1:0]             out_share_q;

  // WRITE QUEUE
  logic [NumBanks-1:0]             bank_read;
  logic [NumBanks-1:0]             drain;
  logic [NumBanks-1:0][  RowW-1:0] drain_row;
  logic [NumBanks-1:0][ShareW-1:0] drain_share;
  logic                            look_hit;
  logic [  ShareW-1:0]             look_share;

  ldr_share_wq #(
      .BankW   (BankW),
      .RowW    (RowW),
      .Depth   (QueueDepth),
      .NumPorts(NumPorts)
  ) u_wq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (tbase.active),
      .push_i       (push_keep),
      .push_bank_i  (wr_bank),
      .push_row_i   (wr_row),
      .push_share_i (wr_share),
      .space_o      (queue_space),
      .busy_i       (bank_read),
      .drain_o      (drain),
      .drain_row_o  (drain_row),
      .drain_share_o(drain_share),
      .look_bank_i  (rd1_bank_q),
      .look_row_i   (rd1_row_q),
      .look_hit_o   (look_hit),
      .look_share_o (look_share)
  );

  // BANKS
  // A read takes its bank in the slot after the request, so a write pushed in the
  // request slot cannot reach the array before the read.
  logic [NumBanks-1:0][ShareW-1:0] sram_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic            sram_en;
    logic            sram_we;
    logic [RowW-1:0] sram_addr;

    assign bank_read[b] = tbase.active & rd1_valid_q & (rd1_bank_q == BankW'(b));

    assign sram_en = bank_read[b] | drain[b];
    assign sram_we = ~bank_read[b];
    assign sram_addr = clear ? RowW'(clear_row_q) : bank_read[b] ? rd1_row_q : drain_row[b];

    ldr_sram #(
        .Depth    (BankRows),
        .Width    (ShareW),
        .MacroRows(MacroRows)
    ) u_sram (
        .clk_i  (clk_i),
        .en_i   (sram_en),
        .we_i   (sram_we),
        .clear_i(clear),
        .addr_i (sram_addr),
        .wdata_i(drain_share[b]),
        .rdata_o(sram_rdata[b])
    );

    always_ff @(posedge clk_i) begin
      if (tbase.active && rd2_valid_q && rd2_bank_q == BankW'(b)) begin
        bank_share_q[b] <= sram_rdata[b];
      end
    end
  end

  // READ PIPELINE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd1_valid_q <= 1'b0;
      rd2_valid_q <= 1'b0;
      rd3_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (tbase.active) begin
      rd1_valid_q <= req_fire;
      rd2_valid_q <= rd1_valid_q;
      rd3_valid_q <= rd2_valid_q;
      out_valid_q <= rd3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbase.active) begin
      rd1_bank_q  <= req_addr[BankW-1:0];
      rd1_row_q   <= req_addr[WordsLog2-1:BankW];
      rd2_bank_q  <= rd1_bank_q;
      rd2_hit_q   <= look_hit;
      rd2_share_q <= look_share;
      rd3_bank_q  <= rd2_bank_q;
      rd3_hit_q   <= rd2_hit_q;
      rd3_share_q <= rd2_share_q;
      if (rd3_valid_q) begin
        out_share_q <= rd3_hit_q ? rd3_share_q : bank_share_q[rd3_bank_q];
      end
    end
  end

  assign rd.valid = out_valid_q & rst_ni;
  assign rd.data  = out_share_q;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{
          wr_writeback[PortProc],
          wr_stamp[PortProc],
          req_addr,
          wr_addr,
          sched.req_slot,
          sched.ar_kind,
          tbase.slot,
          tbase.frame,
          tbase.frame_edge,
          tbase.running,
          tbase.started,
          tbase.tx_ctrl,
          tbase.tx_state,
          tbase.tx_subframe
      };

endmodule
