// Assertions on the frame clock time base and its locked rule.
module ldr_frame_chk
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    localparam int unsigned FrameW = $clog2(FrameCycles),
    localparam int unsigned PosW = FrameW + 1
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   cluster_run_i,
    input frame_mode_e                            mode_q,
    input logic        [     PosW-1:0]            pos_q,
    input logic        [          1:0]            slack_q,
    input logic                                   narrow_band,
    input logic                                   join_q,
    input logic        [ NumLinks-1:0]            meas_valid,
    input logic        [ NumLinks-1:0][MeasW-1:0] meas,
    input logic                                   active,
    input logic        [    SlotW-1:0]            slot,
    input logic        [FrameNumW-1:0]            frame,
    input logic                                   frame_edge,
    input logic                                   running,
    input logic                                   started,
    input ctrl_kind_e                             tx_ctrl,
    input logic        [          3:0]            tx_state
);

  localparam logic [SlotW-1:0] LastSlot = SlotW'(FrameCycles - 2);

  // REFERENCE MEDIAN
  logic signed [MeasW-1:0] code     [NumLinks];
  logic signed [MeasW-1:0] low;
  logic signed [MeasW-1:0] high;
  logic signed [MeasW-1:0] median;
  logic signed [MeasW-1:0] ahead;
  logic signed [MeasW-1:0] behind;
  logic        [      1:0] expected;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      code[l] = meas_valid[l] ? $signed(meas[l]) : '0;
    end
    low = (code[0] < code[1]) ? code[0] : code[1];
    high = (code[0] < code[1]) ? code[1] : code[0];
    high = (high < code[2]) ? high : code[2];
    median = (low > high) ? low : high;
    if (narrow_band) begin
      ahead  = (&meas_valid) ? 3 : 2;
      behind = (&meas_valid) ? -2 : -1;
    end else begin
      ahead  = 4;
      behind = -2;
    end
    if (median >= ahead) begin
      expected = 2'd2;
    end else if (median <= behind) begin
      expected = 2'd0;
    end else begin
      expected = 2'd1;
    end
  end

  // SLACK GAP
  logic [1:0] gap_q;
  logic       after_reset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (running & ~active) begin
      gap_q <= gap_q + 1'b1;
    end else begin
      gap_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    after_reset_q <= ~rst_ni;
  end

  // TIME BASE
  active_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active |-> running);

  edge_is_slot_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_edge |-> active && (slot == '0) && (tx_ctrl == CtrlMarker));

  marker_on_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tx_ctrl == CtrlMarker) |-> frame_edge);

  slots_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && (slot != LastSlot) |=> !running || (active && (slot == $past(
      slot
  ) + 1'b1)));

  last_slot_then_slack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active && (slot == LastSlot) |=> !running || !active || frame_edge);

  slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active |-> slot <= LastSlot);

  slack_at_most_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running && !active |-> gap_q < 2'd2);

  frame_counts_edges :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_edge && $past(
      running
  ) |-> frame == $past(
      frame
  ) + 1'b1);

  started_needs_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started |-> running);

  // The cluster reset follows cluster_run_i at once, so started must too, also in a slot 0
  // that no slack cycle precedes.
  started_with_cluster :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started == (cluster_run_i && running));

  marker_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !after_reset_q && (tx_ctrl == CtrlMarker)
                   |-> tx_state == (($past(
      cluster_run_i
  ) && running) ? 4'(StateStarted) : 4'(StateLocked)));

  beacon_only_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tx_ctrl == CtrlBeacon) |-> !running);

  slack_flit_in_slack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (tx_ctrl == CtrlSlack) |-> running && !active);

  reset_values :
  assert property (@(posedge clk_i) disable iff (!rst_ni) after_reset_q |-> !active && !running && !started);

  // LOCKED RULE
  // Every channel must decide with the same band, so the band may change only around the frame
  // edge and the first slot after a restart.
  band_steady_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   running && active && (slot > SlotW'(1)) |-> $stable(narrow_band));

  slack_follows_median :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (mode_q == ModeLocked) && (pos_q == PosW'(DecidePos)) && !join_q
                   |=> slack_q == $past(
      expected
  ));

endmodule

bind ldr_frame ldr_frame_chk #(
    .FrameCycles(FrameCycles)
) u_ldr_frame_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cluster_run_i(cluster_run_i),
    .mode_q       (mode_q),
    .pos_q        (pos_q),
    .slack_q      (slack_q),
    .narrow_band  (cfg.narrow_band),
    .join_q       (join_q),
    .meas_valid   (meas_valid),
    .meas         (meas),
    .active       (tbase.active),
    .slot         (tbase.slot),
    .frame        (tbase.frame),
    .frame_edge   (tbase.frame_edge),
    .running      (tbase.running),
    .started      (tbase.started),
    .tx_ctrl      (tbase.tx_ctrl),
    .tx_state     (tbase.tx_state)
);
