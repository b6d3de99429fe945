// Frame clock: frame counter, slack, phase detector, initial synchronization and late join.
module ldr_frame
  import ldr_pkg::*;
  import ldr_frame_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,
    input logic             cluster_run_i,

    ldr_cfg_if.dst          cfg,
    ldr_marker_if.frame_clk marker0,
    ldr_marker_if.frame_clk marker1,
    ldr_marker_if.frame_clk marker2,
    ldr_time_if.src         tbase
);

  localparam int unsigned FrameW = $clog2(FrameCycles);
  localparam int unsigned PosW = FrameW + 1;
  localparam int unsigned TsW = FrameW + 2;
  localparam int unsigned PhaseW = FrameW + 2;
  localparam int unsigned ListenCycles = FrameCycles;
  localparam int unsigned RoundW = 5;
  localparam int unsigned SettleW = $clog2(CoarseSettleRounds + 1);
  localparam int unsigned OffsetW = FrameNumW + FrameW;
  localparam int unsigned LonelyW = 3;
  localparam logic [PosW-1:0] LastSlot = PosW'(FrameCycles - 2);
  localparam logic [PosW-1:0] HalfFrame = PosW'(FrameCycles / 2);
  localparam logic signed [FrameW-1:0] JoinWindow = FrameW'(MeasWindow);

  // FRAME STATE
  frame_mode_e                                mode_q;
  frame_mode_e                                mode_d;
  logic        [     PosW-1:0]                pos_q;
  logic        [     PosW-1:0]                pos_d;
  logic        [FrameNumW-1:0]                frame_q;
  logic        [FrameNumW-1:0]                frame_d;
  logic        [          1:0]                slack_q;
  logic        [          1:0]                slack_d;
  logic        [     PosW-1:0]                timer_q;
  logic        [     PosW-1:0]                timer_d;
  logic        [   RoundW-1:0]                rounds_q;
  logic        [   RoundW-1:0]                rounds_d;
  logic        [  SettleW-1:0]                settle_count_q;
  logic        [  SettleW-1:0]                settle_count_d;
  logic                                       lock_pending_q;
  logic                                       lock_pending_d;
  logic                                       lonely_q;
  logic                                       lonely_d;
  logic        [  LonelyW-1:0]                lonely_frames_q;
  logic        [  LonelyW-1:0]                lonely_frames_d;
  logic        [      TsW-1:0]                now_q;
  logic        [  OffsetW-1:0]                jump_q;

  logic                                       has_frame;
  logic        [     PosW-1:0]                last_pos;
  logic                                       at_last;
  logic        [   PhaseW-1:0]                phase;
  logic                                       meas_clear;
  logic        [          7:0]                beacon_phase;
  logic                                       round_sample;
  logic                                       round_apply;
  logic                                       round_armed_q;
  logic                                       round_jump;

  // LINK VIEWS
  logic        [ NumLinks-1:0]                fresh;
  logic        [ NumLinks-1:0][          3:0] state;
  logic        [ NumLinks-1:0]                meas_valid;
  logic        [ NumLinks-1:0][    MeasW-1:0] meas;
  logic        [ NumLinks-1:0]                offset_valid;
  logic        [ NumLinks-1:0][  OffsetW-1:0] offset;
  logic        [ NumLinks-1:0]                rec_new;
  logic        [ NumLinks-1:0]                rec_valid;
  logic        [ NumLinks-1:0][      TsW-1:0] rec_ts;
  logic        [ NumLinks-1:0][FrameNumW-1:0] rec_frame;
  logic        [ NumLinks-1:0][          3:0] rec_state;

  assign has_frame = (mode_q == ModeCoarse) | (mode_q == ModeLocked);
  assign last_pos = LastSlot + PosW'(slack_q);
  assign at_last = (pos_q == last_pos);

  // Past the middle of the frame the slack is decided, so the phase counts down to the next edge.
  assign phase = (pos_q < HalfFrame) ? PhaseW'(pos_q)
                                     : PhaseW'(pos_q) - PhaseW'(last_pos) - PhaseW'(1);
  assign meas_clear = (pos_q == PosW'(DecidePos));
  assign beacon_phase = pos_q[7:0];
  assign round_sample = (mode_q == ModeCoarse) & round_armed_q
                      & (beacon_phase == 8'(CoarseEvalPos - 2));
  assign round_apply = (mode_q == ModeCoarse) & round_armed_q & (beacon_phase == 8'(CoarseEvalPos));

  // A forward jump moves the position back across the evaluation point, so each sub-frame
  // evaluates once and is armed again by its beacon.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      round_armed_q <= 1'b0;
    end else if (round_apply) begin
      round_armed_q <= 1'b0;
    end else if (beacon_phase == 8'h00) begin
      round_armed_q <= 1'b1;
    end
  end

  ldr_frame_rx #(
      .FrameCycles(FrameCycles)
  ) u_rx0 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .marker        (marker0),
      .link_comp_i   (cfg.link_comp[0]),
      .has_frame_i   (has_frame),
      .pos_i         (pos_q[FrameW-1:0]),
      .phase_i       (phase),
      .frame_i       (frame_q),
      .now_i         (now_q),
      .meas_clear_i  (meas_clear),
      .round_clear_i (round_sample),
      .jump_i        (round_jump),
      .jump_value_i  (jump_q),
      .fresh_o       (fresh[0]),
      .state_o       (state[0]),
      .meas_valid_o  (meas_valid[0]),
      .meas_o        (meas[0]),
      .offset_valid_o(offset_valid[0]),
      .offset_o      (offset[0]),
      .rec_new_o     (rec_new[0]),
      .rec_valid_o   (rec_valid[0]),
      .rec_ts_o      (rec_ts[0]),
      .rec_frame_o   (rec_frame[0]),
      .rec_state_o   (rec_state[0])
  );

  ldr_frame_rx #(
      .FrameCycles(FrameCycles)
  ) u_rx1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .marker        (marker1),
      .link_comp_i   (cfg.link_comp[1]),
      .has_frame_i   (has_frame),
      .pos_i         (pos_q[FrameW-1:0]),
      .phase_i       (phase),
      .frame_i       (frame_q),
      .now_i         (now_q),
      .meas_clear_i  (meas_clear),
      .round_clear_i (round_sample),
      .jump_i        (round_jump),
      .jump_value_i  (jump_q),
      .fresh_o       (fresh[1]),
      .state_o       (state[1]),
      .meas_valid_o  (meas_valid[1]),
      .meas_o        (meas[1]),
      .offset_valid_o(offset_valid[1]),
      .offset_o      (offset[1]),
      .rec_new_o     (rec_new[1]),
      .rec_valid_o   (rec_valid[1]),
      .rec_ts_o      (rec_ts[1]),
      .rec_frame_o   (rec_frame[1]),
      .rec_state_o   (rec_state[1])
  );

  ldr_frame_rx #(
      .FrameCycles(FrameCycles)
  ) u_rx2 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .marker        (marker2),
      .link_comp_i   (cfg.link_comp[2]),
      .has_frame_i   (has_frame),
      .pos_i         (pos_q[FrameW-1:0]),
      .phase_i       (phase),
      .frame_i       (frame_q),
      .now_i         (now_q),
      .meas_clear_i  (meas_clear),
      .round_clear_i (round_sample),
      .jump_i        (round_jump),
      .jump_value_i  (jump_q),
      .fresh_o       (fresh[2]),
      .state_o       (state[2]),
      .meas_valid_o  (meas_valid[2]),
      .meas_o        (meas[2]),
      .offset_valid_o(offset_valid[2]),
      .offset_o      (offset[2]),
      .rec_new_o     (rec_new[2]),
      .rec_valid_o   (rec_valid[2]),
      .rec_ts_o      (rec_ts[2]),
      .rec_frame_o   (rec_frame[2]),
      .rec_state_o   (rec_state[2])
  );

  assign round_jump = round_apply & ~lock_pending_q;

  // LOCKED RULE
  logic [1:0] slack_choice;
  logic [1:0] support;

  ldr_frame_slack #(
      .MeasW(MeasW)
  ) u_slack (
      .narrow_i(cfg.narrow_band),
      .valid_i (meas_valid),
      .meas_i  (meas),
      .slack_o (slack_choice)
  );

  assign support = 2'(meas_valid[0]) + 2'(meas_valid[1]) + 2'(meas_valid[2]);

  // START CATCH-UP
  // Two codes beyond CatchCode mean a fault-free neighbour more than 6 cycles away, which the
  // locked bounds never allow, so this only fires while a channel that locked early still trails
  // or leads the others. The step plus the slack stays below the distance that the codes show.
  localparam logic signed [MeasW-1:0] CatchCode = MeasW'(CatchCodeMin);
  localparam logic [PosW-1:0] CatchPos = PosW'(CatchApplyPos);

  logic [NumLinks-1:0] far_late;
  logic [NumLinks-1:0] far_early;
  logic                catch_late;
  logic                catch_early;
  logic                catch_later_q;
  logic                catch_later_d;
  logic                catch_earlier_q;
  logic                catch_earlier_d;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      far_late[l]  = meas_valid[l] & ($signed(meas[l]) >= CatchCode);
      far_early[l] = meas_valid[l] & ($signed(meas[l]) <= -CatchCode);
    end
  end

  assign catch_late = (far_late[0] & far_late[1]) | (far_late[0] & far_late[2])
                    | (far_late[1] & far_late[2]);
  assign catch_early = (far_early[0] & far_early[1]) | (far_early[0] & far_early[2])
                     | (far_early[1] & far_early[2]);

  // ANNOUNCEMENTS
  logic [1:0] announced;

  always_comb begin
    announced = '0;
    for (int l = 0; l < NumLinks; l++) begin
      announced = announced + 2'(fresh[l] & state_announced(state[l]));
    end
  end

  // COARSE ROUND
  logic settled_q;

  ldr_frame_coarse #(
      .OffsetW(OffsetW)
  ) u_coarse (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sample_i (round_sample),
      .compute_i(round_armed_q & (beacon_phase == 8'(CoarseEvalPos - 1))),
      .valid_i  (offset_valid),
      .offset_i (offset),
      .jump_o   (jump_q),
      .settled_o(settled_q)
  );

  // LATE JOIN
  // Two links whose remote edges agree within a few cycles on the same frame number are
  // followed. The join is applied one cycle later from the stored edge time, so the pipeline
  // delay does not shift the adopted edge.
  logic [ NumLinks-1:0] pair_framed;
  logic [ NumLinks-1:0] pair_running;
  logic                 join_framed_ok;
  logic                 join_running_ok;
  logic                 join_hit;
  logic                 join_q;
  logic                 join_running_q;
  logic [      TsW-1:0] join_ts_q;
  logic [FrameNumW-1:0] join_frame_q;
  logic [      TsW-1:0] join_link_ts;
  logic [FrameNumW-1:0] join_link_frame;
  logic [      TsW-1:0] join_age;

  function automatic logic edges_agree(input logic [TsW-1:0] edge_a, input logic [TsW-1:0] edge_b);
    logic signed [TsW-1:0] distance;
    distance = $signed(edge_a - edge_b);
    return (distance <= $signed(TsW'(JoinAgree))) && (distance >= -$signed(TsW'(JoinAgree)));
  endfunction

  logic [NumLinks-1:0][NumLinks-1:0] agree;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      for (int k = 0; k < NumLinks; k++) begin
        agree[l][k] = (k != l) & rec_new[l] & rec_valid[k];
        agree[l][k] &= state_has_frame(rec_state[k]) & (rec_frame[k] == rec_frame[l]);
        agree[l][k] &= edges_agree(rec_ts[l], rec_ts[k]);
      end
    end
  end

  always_comb begin
    pair_framed = '0;
    pair_running = '0;
    join_link_ts = rec_ts[0];
    join_link_frame = rec_frame[0];
    for (int l = NumLinks - 1; l >= 0; l--) begin
      for (int k = 0; k < NumLinks; k++) begin
        if (agree[l][k]) begin
          pair_framed[l] = 1'b1;
          pair_running[l] |= state_running(rec_state[l]) & state_running(rec_state[k]);
        end
      end
      if (pair_framed[l] & (join_framed_ok | pair_running[l])) begin
        join_link_ts = rec_ts[l];
        join_link_frame = rec_frame[l];
      end
    end
  end

  assign join_framed_ok = (mode_q == ModeListen) | (mode_q == ModeAnnounce);
  assign join_running_ok = ((mode_q == ModeCoarse) & ~lock_pending_q)
                         | ((mode_q == ModeLocked) & lonely_q);
  assign join_hit = (join_framed_ok & (|pair_framed)) | (join_running_ok & (|pair_running));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      join_q <= 1'b0;
      join_running_q <= 1'b0;
      join_ts_q <= '0;
      join_frame_q <= '0;
    end else begin
      join_q <= join_hit;
      join_running_q <= |pair_running;
      join_ts_q <= join_link_ts;
      join_frame_q <= join_link_frame;
    end
  end

  assign join_age = now_q - join_ts_q + 1'b1;

  // A locked channel follows a pair only when the pair is outside its own window, so a pair that
  // already agrees with it never restarts its frame.
  logic signed [   FrameW-1:0] join_distance;
  logic                        join_near;
  logic                        join_apply;

  logic        [FrameNumW-1:0] join_frame;
  logic        [     PosW-1:0] join_pos;
  logic                        join_same_frame;

  assign join_pos = PosW'(join_age[FrameW-1:0]);
  assign join_frame = join_frame_q + FrameNumW'(join_age[TsW-1:FrameW]);
  assign join_distance = $signed(join_age[FrameW-1:0] - pos_q[FrameW-1:0] - 1'b1);
  assign join_same_frame = (join_frame == frame_q)
                         | ((join_frame == frame_q + 1'b1) & (join_pos < PosW'(MeasWindow)))
                         | ((join_frame + 1'b1 == frame_q) & (pos_q < PosW'(MeasWindow)));
  assign join_near = (join_distance >= -JoinWindow) & (join_distance <= JoinWindow)
                   & join_same_frame;
  assign join_apply = join_q & ~((mode_q == ModeLocked) & join_near);

  // NEXT STATE
  always_comb begin
    mode_d = mode_q;
    pos_d = pos_q;
    frame_d = frame_q;
    slack_d = slack_q;
    timer_d = timer_q;
    rounds_d = rounds_q;
    settle_count_d = settle_count_q;
    lock_pending_d = lock_pending_q;
    lonely_d = lonely_q;
    lonely_frames_d = lonely_frames_q;
    catch_later_d = 1'b0;
    catch_earlier_d = 1'b0;

    if (join_apply) begin
      mode_d = ModeCoarse;
      pos_d = join_pos;
      frame_d = join_frame;
      slack_d = 2'd1;
      rounds_d = '0;
      settle_count_d = '0;
      lock_pending_d = join_running_q;
      lonely_d = 1'b0;
      lonely_frames_d = '0;
    end else begin
      unique case (mode_q)
        ModeListen: begin
          timer_d = timer_q + 1'b1;
          if ((timer_q == PosW'(ListenCycles - 1)) | (announced >= 2'd2)) begin
            mode_d  = ModeAnnounce;
            timer_d = '0;
          end
        end

        ModeAnnounce: begin
          timer_d = timer_q + 1'b1;
          if (announced >= 2'd2) begin
            mode_d = ModeCoarse;
            pos_d = '0;
            frame_d = '0;
            slack_d = 2'd1;
            rounds_d = '0;
            settle_count_d = '0;
            lock_pending_d = 1'b0;
          end
        end

        default: begin
          pos_d = pos_q + 1'b1;

          if (round_apply & ~lock_pending_q) begin
            {frame_d, pos_d[FrameW-1:0]} = {frame_q, pos_q[FrameW-1:0]} + 1'b1 - jump_q;
            pos_d[FrameW] = 1'b0;
            rounds_d = rounds_q + 1'b1;
            settle_count_d = settled_q ? settle_count_q + 1'b1 : '0;
            if ((settled_q & (settle_count_q == SettleW'(CoarseSettleRounds - 1)))
                | (rounds_q == RoundW'(CoarseMaxRounds - 1))) begin
              lock_pending_d = 1'b1;
            end
          end

          // A catch-up leaves the frame for the rest of this one, since slots must run in order
          // while locked, and locks again at its edge.
          if (mode_q == ModeLocked) begin
            catch_later_d   = catch_later_q & (pos_q != CatchPos);
            catch_earlier_d = catch_earlier_q & (pos_q != CatchPos);
            if ((catch_later_q | catch_earlier_q) & (pos_q == CatchPos)) begin
              mode_d = ModeCoarse;
              pos_d = catch_later_q ? pos_q + 1'b1 - PosW'(CatchStep)
                                    : pos_q + 1'b1 + PosW'(CatchStep);
              lock_pending_d = 1'b1;
            end
          end

          if ((mode_q == ModeLocked) & meas_clear) begin
            catch_later_d = catch_late & ~cluster_run_i;
            catch_earlier_d = catch_early & ~cluster_run_i;
            slack_d = slack_choice;
            lonely_d = (support < 2'd2);
            lonely_frames_d = (support < 2'd2) ? lonely_frames_q + 1'b1 : '0;
          end

          if (at_last) begin
            pos_d   = '0;
            frame_d = frame_q + 1'b1;
            if (mode_q == ModeCoarse) begin
              slack_d = 2'd1;
            end
            if (lock_pending_q) begin
              mode_d = ModeLocked;
              lock_pending_d = 1'b0;
              lonely_d = 1'b0;
              lonely_frames_d = '0;
            end
          end

          // A channel that nobody supports for several frames gives up its frame and listens
          // again, so a group that formed without the other fault-free channels dissolves.
          if (lonely_frames_q == LonelyW'(LonelyFrames)) begin
            mode_d = ModeListen;
            timer_d = '0;
            pos_d = '0;
            frame_d = '0;
            slack_d = 2'd1;
            lock_pending_d = 1'b0;
            lonely_d = 1'b0;
            lonely_frames_d = '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q <= ModeListen;
      pos_q <= '0;
      frame_q <= '0;
      slack_q <= 2'd1;
      timer_q <= '0;
      rounds_q <= '0;
      settle_count_q <= '0;
      lock_pending_q <= 1'b0;
      lonely_q <= 1'b0;
      lonely_frames_q <= '0;
      catch_later_q <= 1'b0;
      catch_earlier_q <= 1'b0;
      now_q <= '0;
    end else begin
      mode_q <= mode_d;
      pos_q <= pos_d;
      frame_q <= frame_d;
      slack_q <= slack_d;
      timer_q <= timer_d;
      rounds_q <= rounds_d;
      settle_count_q <= settle_count_d;
      lock_pending_q <= lock_pending_d;
      lonely_q <= lonely_d;
      lonely_frames_q <= lonely_frames_d;
      catch_later_q <= catch_later_d;
      catch_earlier_q <= catch_earlier_d;
      now_q <= now_q + 1'b1;
    end
  end

  // TIME BASE OUTPUTS
  logic             running_d;
  logic             started_d;
  logic             active_d;
  ctrl_kind_e       tx_ctrl_d;
  logic       [3:0] tx_state_d;

  assign running_d = (mode_d == ModeLocked);
  assign started_d = running_d & cluster_run_i;
  assign active_d = running_d & (pos_d <= LastSlot);

  // Started is taken straight from cluster_run_i, like the cluster reset, so a slot 0 with no
  // slack before it already shows the new value. Only the marker state lags one cycle.
  assign tbase.started = tbase.running & cluster_run_i;

  always_comb begin
    unique case (mode_d)
      ModeLocked: begin
        tx_state_d = started_d ? StateStarted : StateLocked;
        if (pos_d == '0) begin
          tx_ctrl_d = CtrlMarker;
        end else if (pos_d > LastSlot) begin
          tx_ctrl_d = CtrlSlack;
        end else begin
          tx_ctrl_d = CtrlNone;
        end
      end
      ModeCoarse: begin
        tx_state_d = StateCoarse;
        tx_ctrl_d  = (pos_d[7:0] == 8'h00) ? CtrlBeacon : CtrlIdle;
      end
      ModeAnnounce: begin
        tx_state_d = StateAnnounce;
        tx_ctrl_d  = (timer_d[7:0] == 8'h00) ? CtrlBeacon : CtrlIdle;
      end
      default: begin
        tx_state_d = StateListen;
        tx_ctrl_d  = CtrlIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tbase.active <= 1'b0;
      tbase.slot <= '0;
      tbase.frame <= '0;
      tbase.frame_edge <= 1'b0;
      tbase.running <= 1'b0;
      tbase.tx_ctrl <= CtrlIdle;
      tbase.tx_state <= StateListen;
      tbase.tx_subframe <= '0;
    end else begin
      tbase.active <= active_d;
      if (active_d) begin
        tbase.slot <= SlotW'(pos_d);
      end
      tbase.frame <= frame_d;
      tbase.frame_edge <= active_d & (pos_d == '0);
      tbase.running <= running_d;
      tbase.tx_ctrl <= tx_ctrl_d;
      tbase.tx_state <= tx_state_d;
      tbase.tx_subframe <= (mode_d == ModeCoarse) ? SubframeW'(pos_d >> 8) : '0;
    end
  end

  // Channel identity and committed exclusions do not steer the frame clock.
  logic unused_inputs;
  assign unused_inputs = ^{channel_id_i, cfg.exclude, cfg.scrub_en, cfg.rebuild_rate};

endmodule
