// Bound checker of the scrubber: read order, write-back pairing and rebuild pass status.
module ldr_scrub_chk
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned WordsLog2   = WordAddrW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       active,
    input logic       [FrameNumW-1:0] frame,
    input slot_kind_e                 req_kind,
    input logic       [    SlotW-1:0] req_slot,
    input logic                       scrub_en,
    input logic       [          1:0] scrub_period,

    input logic                          res_valid,
    input slot_kind_e                    res_kind,
    input logic       [       SlotW-1:0] res_tx_slot,
    input cw_status_e [NumCodewords-1:0] res_status,

    // SCRUB PORT, THEN REBUILD PORT
    input logic [1:0]                rd_valid,
    input logic [1:0][WordAddrW-1:0] rd_addr,
    input logic [1:0][   StampW-1:0] rd_stamp,
    input logic [1:0]                wr_valid,
    input logic [1:0]                wr_ready,
    input logic [1:0][WordAddrW-1:0] wr_addr,
    input logic [1:0]                wr_writeback,
    input logic [1:0][   StampW-1:0] wr_stamp,
    input logic [1:0][          1:0] lost,          // write-backs lost in this cycle
    input logic [1:0]                full_drop,     // a clean result met a full queue

    input logic       start,
    input logic       busy,
    input logic       done,
    input logic       error,
    input logic [7:0] progress
);

  localparam int unsigned BlockPeriod = FrameCycles / ScrubBlocks;
  localparam int unsigned ShadowSlots = 16;
  localparam int unsigned ShadowW = $clog2(ShadowSlots);
  localparam int unsigned ResultAge = ReadLatency - ArToReq - 1;  // request to res, in slots
  localparam int unsigned WindowSlots = 64;  // age at which the share array drops a write-back
  localparam int unsigned Words = 2 ** WordsLog2;
  localparam int unsigned PortScrub = 0;
  localparam int unsigned PortRebuild = 1;
  localparam int unsigned FlightSlots[2] = '{8, 16};  // design depths, scrub and rebuild

  logic uncorr;
  always_comb begin
    uncorr = 1'b0;
    for (int j = 0; j < NumCodewords; j++) begin
      if (res_status[j] == CwUncorr) uncorr = 1'b1;
    end
  end

  // EXPECTED SCRUB READ
  logic [31:0] scrub_expect;
  logic scrub_frame;
  assign scrub_frame = ((frame & ((16'd1 << scrub_period) - 1'b1)) == '0);
  assign scrub_expect = ((32'(frame >> scrub_period) * 64) +
      (32'(req_slot) + 32'd8) / BlockPeriod * 4 - 4 + (32'(req_slot) + 32'd8) % BlockPeriod) %
      Words;

  // EXPECTED REBUILD READ
  logic [WordsLog2-1:0] pass_pointer_q;  // next address, held at the last one
  logic pass_issue_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_pointer_q <= '0;
      pass_issue_q   <= 1'b0;
    end else if (active) begin
      if (start) begin
        pass_pointer_q <= '0;
        pass_issue_q   <= 1'b1;
      end else if (rd_valid[PortRebuild]) begin
        if (pass_pointer_q == WordsLog2'(Words - 1)) begin
          pass_issue_q <= 1'b0;
        end else begin
          pass_pointer_q <= pass_pointer_q + 1'b1;
        end
      end
    end
  end

  // SHADOW OF READS AND WRITE-BACKS
  // Reads in flight and clean results per port, in order, kept apart from the design.
  logic [1:0][ShadowSlots-1:0][WordsLog2-1:0] fl_addr_q;
  logic [1:0][ShadowSlots-1:0][StampW-1:0] fl_stamp_q;
  logic [1:0][ShadowSlots-1:0][SlotW-1:0] fl_slot_q;
  logic [ShadowSlots-1:0] fl_current_q;  // rebuild read of the pass now running
  logic [1:0][ShadowW-1:0] fl_rd_q;
  logic [1:0][ShadowW:0] fl_count_q;
  logic [1:0][ShadowSlots-1:0][WordsLog2-1:0] wb_addr_q;
  logic [1:0][ShadowSlots-1:0][StampW-1:0] wb_stamp_q;
  logic [1:0][ShadowW-1:0] wb_rd_q;
  logic [1:0][ShadowW:0] wb_count_q;
  logic [1:0] match;
  logic [1:0] keep;
  logic [1:0] push;
  logic [1:0] wb_ok;
  logic [1:0] age_ok;
  logic [1:0] lost_ok;
  logic [1:0] keep_q;
  logic [1:0][WordsLog2-1:0] keep_addr_q;
  logic [1:0][StampW-1:0] keep_stamp_q;
  logic last_match;

  for (genvar p = 0; p < 2; p++) begin : g_port
    localparam slot_kind_e Kind = (p == PortScrub) ? SlotScrub : SlotRebuild;
    logic [ShadowW-1:0] fl_wr;
    logic [ShadowW-1:0] wb_wr;
    logic [ StampW-1:0] head_age;
    assign fl_wr = fl_rd_q[p] + fl_count_q[p][ShadowW-1:0];
    assign wb_wr = wb_rd_q[p] + wb_count_q[p][ShadowW-1:0];

    assign match[p] = active && res_valid && (res_kind == Kind) && (fl_count_q[p] != '0) &&
        (res_tx_slot == fl_slot_q[p][fl_rd_q[p]]);
    assign keep[p] = match[p] && !uncorr;
    assign push[p] = active && wr_valid[p] && wr_ready[p];
    assign wb_ok[p] = !push[p] || (wr_writeback[p] && (wb_count_q[p] != '0) &&
        (wr_addr[p][WordsLog2-1:0] == wb_addr_q[p][wb_rd_q[p]]) &&
        (wr_stamp[p] == wb_stamp_q[p][wb_rd_q[p]]));
    assign head_age = rd_stamp[p] - fl_stamp_q[p][fl_rd_q[p]];
    assign age_ok[p] = (fl_count_q[p] == '0) || (head_age <= StampW'(ResultAge));

    // A loss is a clean result that met a full queue or a push too old for the drop check.
    logic [StampW-1:0] push_age;
    assign push_age = rd_stamp[p] - wb_stamp_q[p][wb_rd_q[p]];
    assign lost_ok[p] = lost[p] == 2'(active && keep_q[p] && full_drop[p]) +
        2'(push[p] && push_age >= StampW'(WindowSlots));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        fl_rd_q[p] <= '0;
        fl_count_q[p] <= '0;
        wb_rd_q[p] <= '0;
        wb_count_q[p] <= '0;
        keep_q[p] <= 1'b0;
      end else if (active) begin
        if (rd_valid[p]) begin
          fl_addr_q[p][fl_wr]  <= rd_addr[p][WordsLog2-1:0];
          fl_stamp_q[p][fl_wr] <= rd_stamp[p];
          fl_slot_q[p][fl_wr]  <= req_slot;
        end
        fl_rd_q[p] <= fl_rd_q[p] + ShadowW'(match[p]);
        fl_count_q[p] <= fl_count_q[p] + (ShadowW + 1)'(rd_valid[p]) - (ShadowW + 1)'(match[p]);
        keep_q[p] <= keep[p];
        if (keep[p]) begin
          keep_addr_q[p]  <= fl_addr_q[p][fl_rd_q[p]];
          keep_stamp_q[p] <= fl_stamp_q[p][fl_rd_q[p]];
        end
        // A write-back that met a full queue never enters.
        if (keep_q[p] && !full_drop[p]) begin
          wb_addr_q[p][wb_wr]  <= keep_addr_q[p];
          wb_stamp_q[p][wb_wr] <= keep_stamp_q[p];
        end
        wb_rd_q[p] <= wb_rd_q[p] + ShadowW'(push[p]);
        wb_count_q[p] <= wb_count_q[p] + (ShadowW + 1)'(keep_q[p] && !full_drop[p]) -
            (ShadowW + 1)'(push[p]);
      end
    end
  end

  // PASS STATUS
  logic done_expect_q;
  logic error_expect_q;

  logic pass_result;
  assign pass_result = match[PortRebuild] && fl_current_q[fl_rd_q[PortRebuild]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fl_current_q <= '0;
    end else if (active) begin
      for (int i = 0; i < ShadowSlots; i++) begin
        if (start) begin
          fl_current_q[i] <= 1'b0;
        end
        if (rd_valid[PortRebuild] && (ShadowW'(i) == g_port[PortRebuild].fl_wr)) begin
          fl_current_q[i] <= 1'b1;
        end
      end
    end
  end
  assign last_match = pass_result &&
      (fl_addr_q[PortRebuild][fl_rd_q[PortRebuild]] == WordsLog2'(Words - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_expect_q  <= 1'b0;
      error_expect_q <= 1'b0;
    end else if (active) begin
      done_expect_q <= busy && !start && last_match;
      if (start) begin
        error_expect_q <= 1'b0;
      end else if ((pass_result && uncorr) || lost[PortRebuild] != '0) begin
        error_expect_q <= 1'b1;
      end
    end
  end

  // SHARE STAMP
  // The design takes its ages from a registered copy of the stamp, which is exact only
  // while the stamp is 0 after reset and steps by one per active cycle.
  logic [1:0][StampW-1:0] stamp_expect_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stamp_expect_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        stamp_expect_q[p] <= rd_stamp[p] + StampW'(active);
      end
    end
  end

  logic scrub_ok;
  logic rebuild_ok;
  logic status_ok;

  assign scrub_ok = !(active && rd_valid[PortScrub]) || ((req_kind == SlotScrub) && scrub_en &&
      scrub_frame && (32'(rd_addr[PortScrub]) == scrub_expect));
  assign rebuild_ok = !(active && rd_valid[PortRebuild]) || ((req_kind == SlotRebuild) &&
      pass_issue_q && busy && !start && (rd_addr[PortRebuild] == WordAddrW'(pass_pointer_q)));
  assign status_ok = (done == done_expect_q) && (error == error_expect_q) &&
      (!done || busy) && (progress == 8'({pass_pointer_q, 8'd0} >> WordsLog2));

  // PROOF PROPERTIES
  a_scrub_read :
  assert property (@(posedge clk_i) !rst_ni || scrub_ok);
  a_rebuild_read :
  assert property (@(posedge clk_i) !rst_ni || rebuild_ok);
  a_scrub_writeback :
  assert property (@(posedge clk_i) !rst_ni || wb_ok[PortScrub]);
  a_rebuild_writeback :
  assert property (@(posedge clk_i) !rst_ni || wb_ok[PortRebuild]);
  a_status :
  assert property (@(posedge clk_i) !rst_ni || status_ok);
  a_result_age :
  assert property (@(posedge clk_i) !rst_ni || (&age_ok));
  a_reset_quiet :
  assert property (@(posedge clk_i) rst_ni || (rd_valid == '0 && wr_valid == '0));
  a_lost_count :
  assert property (@(posedge clk_i) !rst_ni || (&lost_ok));
  a_stamp_step :
  assert property (@(posedge clk_i) !rst_ni || (rd_stamp == stamp_expect_q));

`ifndef FORMAL
  // SEQUENCE FORMS FOR SIMULATION
  for (genvar p = 0; p < 2; p++) begin : g_seq
    a_flight_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (active && rd_valid[p]) |-> (fl_count_q[p] < (ShadowW + 1)'(FlightSlots[p])));
    a_wb_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (active && wr_valid[p] && !wr_ready[p]) |=>
        (wr_valid[p] && $stable(
        wr_addr[p]
    ) && $stable(
        wr_stamp[p]
    )));
    a_wb_pairing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (active && wr_valid[p] && wr_ready[p]) |-> wb_ok[p]);
  end

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (active && done) |=> !done);
  a_start_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (active && start) |=> (busy && !error));
`endif

endmodule

bind ldr_scrub ldr_scrub_chk #(
    .FrameCycles(FrameCycles),
    .WordsLog2  (WordsLog2)
) u_scrub_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .active(tbase.active),
    .frame(tbase.frame),
    .req_kind(sched.req_kind),
    .req_slot(sched.req_slot),
    .scrub_en(regcfg.scrub_en),
    .scrub_period(regcfg.scrub_period),
    .res_valid(res.valid),
    .res_kind(res.kind),
    .res_tx_slot(res.tx_slot),
    .res_status(res.status),
    .rd_valid({rebuild.rd_valid, scrub.rd_valid}),
    .rd_addr({rebuild.rd_addr, scrub.rd_addr}),
    .rd_stamp({rebuild.rd_stamp, scrub.rd_stamp}),
    .wr_valid({rebuild.wr_valid, scrub.wr_valid}),
    .wr_ready({rebuild.wr_ready, scrub.wr_ready}),
    .wr_addr({rebuild.wr_addr, scrub.wr_addr}),
    .wr_writeback({rebuild.wr_writeback, scrub.wr_writeback}),
    .wr_stamp({rebuild.wr_stamp, scrub.wr_stamp}),
    .lost({rebuild_lost, scrub_lost}),
    .full_drop({
      u_rebuild_wb.keep_q && u_rebuild_wb.queue_full && !u_rebuild_wb.queue_pop,
      u_scrub_wb.keep_q && u_scrub_wb.queue_full && !u_scrub_wb.queue_pop
    }),
    .start(tbase.active && ctl.start),
    .busy(ctl.busy),
    .done(ctl.done),
    .error(ctl.error),
    .progress(ctl.progress)
);
