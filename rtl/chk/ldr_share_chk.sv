// Assertions on the share array ports, write queue and read pipeline.
module ldr_share_chk
  import ldr_pkg::*;
#(
    parameter int unsigned BankW = 2,
    parameter int unsigned RowW = 8,
    parameter int unsigned Depth = 8,
    parameter int unsigned NumPorts = 3,
    parameter int unsigned WordsLog2 = WordAddrW,
    localparam int unsigned NumBanks = 2 ** BankW,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned ReqToRead = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush,
    input logic       active,
    input slot_kind_e req_kind,
    input logic       init_busy,

    // REQUESTER PORTS
    input logic                                proc_rd_valid,
    input logic                                scrub_rd_valid,
    input logic                                rebuild_rd_valid,
    input logic [WordAddrW-1:0]                proc_rd_addr,
    input logic [WordAddrW-1:0]                scrub_rd_addr,
    input logic [WordAddrW-1:0]                rebuild_rd_addr,
    input logic [ NumPorts-1:0]                wr_valid,
    input logic [ NumPorts-1:0][WordAddrW-1:0] wr_addr,
    input logic [ NumPorts-1:0][   ShareW-1:0] wr_share,
    input logic [ NumPorts-1:0]                wr_writeback,
    input logic [ NumPorts-1:0][   StampW-1:0] wr_stamp,
    input logic                                wr_ready,
    input logic                                proc_ready,
    input logic                                scrub_ready,
    input logic                                rebuild_ready,
    input logic                                rd_valid,
    input logic [   ShareW-1:0]                rd_data,

    // WRITE QUEUE
    input logic [NumPorts-1:0]             push_keep,
    input logic [NumPorts-1:0][ BankW-1:0] push_bank,
    input logic [NumPorts-1:0][  RowW-1:0] push_row,
    input logic [NumBanks-1:0]             drain,
    input logic [NumBanks-1:0]             bank_read,
    input logic [NumBanks-1:0][CountW-1:0] count,
    input logic [NumBanks-1:0][ Depth-1:0] fresh,
    input logic [    RowW-1:0]             row      [NumBanks][Depth],
    input logic [  ShareW-1:0]             share    [NumBanks][Depth]
);

  if (WordsLog2 > WordAddrW) begin : gen_bad_size
    $error("ldr_share_chk: WordsLog2 out of range");
  end

  // READS TAKEN
  logic                 request;
  logic [ReqToRead-1:0] request_q;

  always_comb begin
    unique case (req_kind)
      SlotProc: request = proc_rd_valid;
      SlotScrub: request = scrub_rd_valid;
      SlotRebuild: request = rebuild_rd_valid;
      default: request = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else if (active) begin
      request_q <= {request_q[ReqToRead-2:0], request & ~init_busy};
    end
  end

  // WRITES HELD
  // The restart slot is the one exception to the hold rule. In it the processor port, and no
  // other, may withdraw a refused write, as the AXI flush of a partly received burst does.
  localparam int unsigned PortProc = 0;
  logic [NumPorts-1:0] hold_q;
  logic [NumPorts-1:0] held_same;
  logic [NumPorts-1:0] withdrawn;
  logic [NumPorts-1:0][WordAddrW-1:0] hold_addr_q;
  logic [NumPorts-1:0][ShareW-1:0] hold_share_q;
  logic [NumPorts-1:0] hold_writeback_q;
  logic [NumPorts-1:0][StampW-1:0] hold_stamp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (active) begin
      hold_q <= wr_valid & ~{NumPorts{wr_ready}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (active) begin
      hold_addr_q      <= wr_addr;
      hold_share_q     <= wr_share;
      hold_writeback_q <= wr_writeback;
      hold_stamp_q     <= wr_stamp;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      held_same[p] = wr_valid[p] && wr_addr[p] == hold_addr_q[p] &&
          wr_share[p] == hold_share_q[p] && wr_writeback[p] == hold_writeback_q[p] &&
          wr_stamp[p] == hold_stamp_q[p];
      withdrawn[p] = (p == PortProc) && active && flush && !wr_valid[p];
    end
  end

  // QUEUE BOUNDS AND CONSERVATION
  logic [NumBanks-1:0][CountW+1:0] next_count;
  logic [31:0] pushed_q;
  logic [31:0] drained_q;
  logic [31:0] pushes;
  logic [31:0] drains;
  logic [31:0] held;

  always_comb begin
    pushes = '0;
    drains = '0;
    held   = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      next_count[b] = (CountW + 2)'(count[b]) - (CountW + 2)'(drain[b]);
      drains = drains + 32'(drain[b]);
      held = held + 32'(count[b]);
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (push_keep[p]) begin
        next_count[push_bank[p]] = next_count[push_bank[p]] + 1'b1;
        pushes = pushes + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed_q  <= '0;
      drained_q <= '0;
    end else if (active) begin
      pushed_q  <= pushed_q + pushes;
      drained_q <= drained_q + drains;
    end
  end

  // QUEUE ORDER
  // Every entry either holds, moves one place toward the head on a drain, or is the
  // landing place of a push behind the older ports of its slot.
  logic [    RowW-1:0]            expect_row     [NumBanks][Depth];
  logic [  ShareW-1:0]            expect_share   [NumBanks][Depth];
  logic [    RowW-1:0]            expect_row_q   [NumBanks][Depth];
  logic [  ShareW-1:0]            expect_share_q [NumBanks][Depth];
  logic [NumBanks-1:0][Depth-1:0] expect_live;
  logic [NumBanks-1:0][Depth-1:0] expect_fresh;
  logic [NumBanks-1:0][Depth-1:0] expect_live_q;
  logic [NumBanks-1:0][Depth-1:0] expect_fresh_q;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (drain[b] && i + 1 < Depth) begin
          expect_row[b][i]   = row[b][(i+1)%Depth];
          expect_share[b][i] = share[b][(i+1)%Depth];
        end else begin
          expect_row[b][i]   = row[b][i];
          expect_share[b][i] = share[b][i];
        end
        expect_live[b][i]  = (CountW + 2)'(i) < next_count_base(count[b], drain[b]);
        expect_fresh[b][i] = 1'b0;
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (push_keep[p]) begin
        automatic
        logic [CountW+1:0]
        landing = next_count_base(
            count[push_bank[p]], drain[push_bank[p]]
        );
        for (int unsigned q = 0; q < p; q++) begin
          if (push_keep[q] && push_bank[q] == push_bank[p]) begin
            landing = landing + 1'b1;
          end
        end
        for (int unsigned i = 0; i < Depth; i++) begin
          if (landing == (CountW + 2)'(i)) begin
            expect_row[push_bank[p]][i]   = push_row[p];
            expect_share[push_bank[p]][i] = wr_share[p];
            expect_live[push_bank[p]][i]  = 1'b1;
            expect_fresh[push_bank[p]][i] = 1'b1;
          end
        end
      end
    end
  end

  function automatic logic [CountW+1:0] next_count_base(input logic [CountW-1:0] entries,
                                                        input logic drained);
    return (CountW + 2)'(entries) - (CountW + 2)'(drained);
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_live_q  <= '0;
      expect_fresh_q <= '0;
    end else if (active) begin
      expect_live_q  <= expect_live;
      expect_fresh_q <= expect_fresh;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active) begin
      expect_row_q   <= expect_row;
      expect_share_q <= expect_share;
    end
  end

`ifndef FORMAL
  // Inputs used by the proof forms only
  logic unused_proof_inputs;
  assign unused_proof_inputs = ^{proc_rd_addr, scrub_rd_addr, rebuild_rd_addr, rd_data};

  // CONCURRENT ASSERTIONS
  a_proc_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && proc_rd_valid |-> req_kind == SlotProc);
  a_scrub_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && scrub_rd_valid |-> req_kind == SlotScrub);
  a_rebuild_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && rebuild_rd_valid |-> req_kind == SlotRebuild);

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid == request_q[ReqToRead-1]);

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !wr_ready && !rd_valid && init_busy);
  a_init_quiet :
  assert property (@(posedge clk_i) init_busy |-> !wr_ready && !rd_valid);
  a_ready_common :
  assert property (@(posedge clk_i) proc_ready == wr_ready && scrub_ready == wr_ready &&
                   rebuild_ready == wr_ready);

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    a_write_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hold_q[p] |-> held_same[p] || withdrawn[p]);
    a_keep_handshake :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     push_keep[p] |-> active && wr_valid[p] && wr_ready);
  end

  a_entries_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held == pushed_q - drained_q);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     count[b] <= CountW'(Depth) && next_count[b] <= (CountW + 2)'(Depth));
    a_drain_nonempty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) drain[b] |-> count[b] != '0 && active);
    a_read_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(drain[b] && bank_read[b]));

    for (genvar i = 0; i < Depth; i++) begin : gen_entry
      a_entry_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni) expect_live_q[b][i] |->
                       row[b][i] == expect_row_q[b][i] && share[b][i] == expect_share_q[b][i] &&
                       fresh[b][i] == expect_fresh_q[b][i]);
      a_entry_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       expect_live_q[b][i] == (CountW'(i) < count[b]));
    end
  end

  c_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active && !init_busy && !wr_ready);
  c_three_pushes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &push_keep);
`else
  // PROOF FORMS
  // The proof flow takes one expression per property, so each implication is folded
  // by hand. One watched word is checked, and its shadow takes the pushes the queue
  // keeps, in port order. The word is sampled from an undriven net, which the proof
  // flow makes free in every step, in the first reset cycle and then held. Entry
  // order is left to simulation, because its copy of the queue doubles the proof
  // model, and a wrong order shows up as a wrong read of the watched word anyway.
  logic [WordsLog2-1:0] watch_free;
  logic [WordsLog2-1:0] watch_word;
  logic                 reset_seen_q = 1'b0;
  logic [WordAddrW-1:0] request_addr;
  logic                 request_watch;
  logic                 shadow_known_q;
  logic [   ShareW-1:0] shadow_q;
  logic [   ShareW-1:0] shadow_next;
  logic [ReqToRead-1:0] watch_valid_q;
  logic [   ShareW-1:0] watch_share_q       [ReqToRead];

  always_comb begin
    unique case (req_kind)
      SlotScrub: request_addr = scrub_rd_addr;
      SlotRebuild: request_addr = rebuild_rd_addr;
      default: request_addr = proc_rd_addr;
    endcase
    request_watch = request && !init_busy && request_addr[WordsLog2-1:0] == watch_word;
    shadow_next   = shadow_q;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (push_keep[p] && wr_addr[p][WordsLog2-1:0] == watch_word) begin
        shadow_next = wr_share[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!reset_seen_q) begin
      watch_word <= watch_free;
    end
  end

  // The zeroing pass leaves the watched word at zero.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q   <= 1'b1;
      shadow_known_q <= 1'b0;
      shadow_q       <= '0;
      watch_valid_q  <= '0;
    end else begin
      if (init_busy) begin
        shadow_known_q <= 1'b1;
        shadow_q       <= '0;
      end else if (active) begin
        shadow_q <= shadow_next;
      end
      if (active) begin
        watch_valid_q <= {watch_valid_q[ReqToRead-2:0], request_watch && shadow_known_q};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active) begin
      watch_share_q[0] <= shadow_q;
      for (int unsigned i = 1; i < ReqToRead; i++) begin
        watch_share_q[i] <= watch_share_q[i-1];
      end
    end
  end

  logic                checking;
  logic                read_data_ok;
  logic                read_latency_ok;
  logic                entries_kept_ok;
  logic                quiet_ok;
  logic [NumBanks-1:0] bank_ok;

  assign checking = rst_ni && reset_seen_q;
  assign read_data_ok = !(checking && watch_valid_q[ReqToRead-1]) ||
      (rd_valid && rd_data == watch_share_q[ReqToRead-1]);
  assign read_latency_ok = !checking || rd_valid == request_q[ReqToRead-1];
  assign entries_kept_ok = !checking || held == pushed_q - drained_q;
  assign quiet_ok = !(reset_seen_q && (!rst_ni || init_busy)) || (!wr_ready && !rd_valid);

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_ok[b] = !checking || (count[b] <= CountW'(Depth) &&
          next_count[b] <= (CountW + 2)'(Depth) && !(drain[b] && bank_read[b]));
    end
  end

  always_comb begin
    if (!reset_seen_q) assume (!rst_ni);
  end

  f_read_data :
  assert property (@(posedge clk_i) read_data_ok);
  f_read_latency :
  assert property (@(posedge clk_i) read_latency_ok);
  f_entries_kept :
  assert property (@(posedge clk_i) entries_kept_ok);
  f_quiet :
  assert property (@(posedge clk_i) quiet_ok);
  f_banks :
  assert property (@(posedge clk_i) &bank_ok);
`endif

endmodule

bind ldr_share ldr_share_chk #(
    .BankW    (BankW),
    .RowW     (RowW),
    .Depth    (QueueDepth),
    .NumPorts (NumPorts),
    .WordsLog2(WordsLog2)
) u_share_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .flush           (flush_i),
    .active          (tbase.active),
    .req_kind        (sched.req_kind),
    .init_busy       (init_busy_o),
    .proc_rd_valid   (proc.rd_valid),
    .scrub_rd_valid  (scrub.rd_valid),
    .rebuild_rd_valid(rebuild.rd_valid),
    .proc_rd_addr    (proc.rd_addr),
    .scrub_rd_addr   (scrub.rd_addr),
    .rebuild_rd_addr (rebuild.rd_addr),
    .wr_valid        (wr_valid),
    .wr_addr         (wr_addr),
    .wr_share        (wr_share),
    .wr_writeback    (wr_writeback),
    .wr_stamp        (wr_stamp),
    .wr_ready        (wr_ready),
    .proc_ready      (proc.wr_ready),
    .scrub_ready     (scrub.wr_ready),
    .rebuild_ready   (rebuild.wr_ready),
    .rd_valid        (rd.valid),
    .rd_data         (rd.data),
    .push_keep       (push_keep),
    .push_bank       (wr_bank),
    .push_row        (wr_row),
    .drain           (drain),
    .bank_read       (bank_read),
    .count           (u_wq.count_q),
    .fresh           (u_wq.fresh_q),
    .row             (u_wq.row_q),
    .share           (u_wq.share_q)
);
