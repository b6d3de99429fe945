// Receive half of a link: delineation, slot counting and elastic-buffer writes.
module ldr_link_rx
  import ldr_pkg::*;
  import ldr_link_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic             rx_clk_i,
    input logic             rx_rst_ni,
    input logic             rx_valid_i,
    input logic [FlitW-1:0] rx_data_i,

    input logic [PosW-1:0] release_pos_i,  // core release pointer, synchronized

    // ELASTIC-BUFFER WRITE
    output logic                        wr_en_o,
    output logic        [EbufAddrW-1:0] wr_addr_o,
    output ebuf_entry_t                 wr_entry_o,
    output logic        [     PosW-1:0] pos_next_o,

    // TO THE CORE DOMAIN
    output logic                         marker_toggle_o,
    output marker_hold_t                 marker_hold_o,
    output logic                         in_sync_o,
    output logic         [CrcCountW-1:0] crc_count_next_o
);

  localparam logic [SlotW-1:0] LastSlot = SlotW'(FrameCycles - 2);

  // ALIGNER STATE
  align_state_e                  state_q;
  logic         [   OffsetW-1:0] offset_q;
  logic         [    CountW-1:0] count_q;
  logic         [     FlitW-1:0] prev_word_q;
  logic                          prev_valid_q;

  // ALIGNED FLIT
  logic         [  PayloadW-1:0] flit_q;
  logic         [SlotCosets-1:0] flit_cosets_q;  // data cosets the CRC matched
  logic                          flit_ctrl_q;
  logic                          flit_valid_q;
  logic                          flit_sync_q;

  // FRAMING STATE
  logic                          framed_q;
  logic         [ TagFrameW-1:0] frame_q;
  logic         [     SlotW-1:0] slot_q;
  logic         [      PosW-1:0] pos_q;
  logic                          toggle_q;
  marker_hold_t                  hold_q;
  logic         [ CrcCountW-1:0] crc_count_q;

  // DELINEATION
  // Control flits that no sender can produce count as failures: unknown kinds, a marker or
  // beacon too soon after the last one, and a run of slack longer than any slack period.
  logic         [   2*FlitW-1:0] pair;
  logic         [     FlitW-1:0] window;
  logic         [      CrcW-1:0] crc;
  logic         [      CrcW-1:0] syndrome;
  logic         [SlotCosets-1:0] window_cosets;
  logic                          window_data;
  logic                          window_crc_ctrl;
  logic                          window_ctrl;
  ctrl_kind_e                    window_kind;
  logic                          window_mark;
  logic                          window_slack;
  logic                          gap_ok;
  logic         [      GapW-1:0] gap_q;
  logic         [ SlackRunW-1:0] slack_run_q;
  logic                          word_valid;
  logic                          window_good;
  logic         [   OffsetW-1:0] offset_slip;

  assign pair = {prev_word_q, rx_data_i};
  assign window = FlitW'(pair >> offset_q);
  assign crc = crc8(window[FlitW-1-:PayloadW]);
  assign syndrome = window[CrcW-1:0] ^ crc;

  // Alignment takes a data flit of any slot, since the slot is not known before the first
  // marker. The slot check waits for the second stage.
  for (genvar i = 0; i < SlotCosets; i++) begin : g_coset
    assign window_cosets[i] = syndrome == crc_coset_data(SlotCosetW'(i));
  end

  assign window_data = |window_cosets;
  assign window_kind = ctrl_kind_e'(window[FlitW-1-:$bits(ctrl_kind_e)]);
  assign window_crc_ctrl = syndrome == CrcCosetCtrl;
  assign window_mark = window_crc_ctrl & (window_kind == CtrlMarker || window_kind == CtrlBeacon);
  assign window_slack = window_crc_ctrl & (window_kind == CtrlSlack);
  assign gap_ok = gap_q == GapW'(MarkerGap);
  assign window_ctrl = (window_mark & gap_ok) |
      (window_slack & (slack_run_q != SlackRunW'(MaxSlackRun))) |
      (window_crc_ctrl & (window_kind == CtrlIdle));
  assign word_valid = rx_valid_i & prev_valid_q;
  assign window_good = word_valid & (window_data | window_ctrl);
  assign offset_slip = (offset_q == OffsetW'(FlitW - 1)) ? '0 : offset_q + 1'b1;

  always_ff @(posedge rx_clk_i) begin
    if (!rx_rst_ni) begin
      state_q       <= AlignHunt;
      offset_q      <= '0;
      count_q       <= '0;
      prev_word_q   <= '0;
      prev_valid_q  <= 1'b0;
      flit_q        <= '0;
      flit_cosets_q <= '0;
      flit_ctrl_q   <= 1'b0;
      flit_valid_q  <= 1'b0;
      flit_sync_q   <= 1'b0;
      gap_q         <= '0;
      slack_run_q   <= '0;
    end else begin
      if (window_mark && gap_ok) begin
        gap_q <= '0;
      end else if (!gap_ok) begin
        gap_q <= gap_q + 1'b1;
      end
      if (!window_slack) begin
        slack_run_q <= '0;
      end else if (slack_run_q != SlackRunW'(MaxSlackRun)) begin
        slack_run_q <= slack_run_q + 1'b1;
      end

      prev_word_q   <= rx_data_i;
      prev_valid_q  <= rx_valid_i;
      flit_q        <= window[FlitW-1-:PayloadW];
      flit_cosets_q <= window_cosets;
      flit_ctrl_q   <= window_ctrl;
      flit_valid_q  <= word_valid;
      flit_sync_q   <= state_q == AlignSync;

      unique case (state_q)
        AlignHunt: begin
          if (window_good) begin
            state_q <= AlignPresync;
            count_q <= CountW'(1);
          end else if (word_valid) begin
            offset_q <= offset_slip;
          end
        end
        AlignPresync: begin
          if (window_good) begin
            count_q <= count_q + 1'b1;
            if (count_q == CountW'(PresyncFlits - 1)) begin
              state_q <= AlignSync;
              count_q <= '0;
            end
          end else begin
            state_q  <= AlignHunt;
            offset_q <= offset_slip;
          end
        end
        AlignSync: begin
          if (window_good) begin
            count_q <= '0;
          end else begin
            count_q <= count_q + 1'b1;
            if (count_q == CountW'(LossFlits - 1)) begin
              state_q  <= AlignHunt;
              count_q  <= '0;
              offset_q <= offset_slip;
            end
          end
        end
        default: begin
          state_q <= AlignHunt;
        end
      endcase
    end
  end

  // FLIT CLASSES
  ctrl_payload_t                  ctrl;
  logic          [SlotCosetW-1:0] coset_expected;
  logic                           in_slot;
  logic                           good_data;
  logic                           good_ctrl;
  logic                           failed;
  logic                           crc_failed;
  logic                           sync_flit;
  logic                           slack_flit;
  logic                           in_tail;
  logic                           park;
  logic                           infer;
  logic                           slot_flit;
  logic          [      PosW-1:0] pos_new;
  logic          [      PosW-1:0] pos_ahead;
  logic                           guard_ok;
  logic          [     SlotW-1:0] slot_new;
  logic          [  PayloadW-1:0] key;
  logic          [  PayloadW-1:0] key_q;
  logic                           parked_q;
  logic          [      PosW-1:0] parked_pos_q;

  assign ctrl = ctrl_payload_t'(flit_q);

  // SLOT CHECK
  // A data flit must carry the coset of the slot it takes. After a flit that the PHY
  // repeated or dropped, every data flit up to the next marker fails here, so those slots
  // are erased and counted as failed flits instead of holding another slot's share.
  assign coset_expected = parked_q ? SlotCosetW'(1) : slot_q[SlotCosetW-1:0] + 1'b1;
  assign in_slot = ~framed_q | flit_cosets_q[coset_expected];
  assign good_data = flit_sync_q & flit_valid_q & in_slot & (|flit_cosets_q);
  assign good_ctrl = flit_sync_q & flit_valid_q & flit_ctrl_q;
  assign failed = flit_sync_q & ~good_data & ~good_ctrl;
  assign crc_failed = failed & flit_valid_q;
  assign sync_flit = good_ctrl & (ctrl.kind == CtrlMarker || ctrl.kind == CtrlBeacon);
  assign slack_flit = good_ctrl & (ctrl.kind == CtrlSlack);

  // LOST CONTROL FLITS
  // After the last slot of a frame only slack and the marker can follow. A failed flit there
  // is parked on the next position. If data follows, it was the marker, and the frame is
  // based on the parked position. If slack or a marker follows, it was slack. A second
  // failure before that is ambiguous and drops framing.
  assign in_tail = framed_q & (slot_q == LastSlot);
  assign park = in_tail & failed & ~parked_q;
  assign infer = parked_q & good_data;
  assign slot_flit = framed_q & (good_data | failed) & ~in_tail & ~infer;

  // The core is releasing up to release_pos_i, so a write that far ahead would land on an
  // entry it has not read yet. Such a write is refused and framing is dropped.
  assign pos_new = pos_q + 1'b1;
  assign pos_ahead = pos_new - release_pos_i;
  assign guard_ok = pos_ahead < PosW'(GuardLimit);

  // DESCRAMBLER
  assign slot_new = infer ? SlotW'(1) : slot_q + 1'b1;

  always_comb begin
    if (infer) begin
      key = ScramblerFirst;
    end else if (slot_new[PosW-1:0] == '0) begin
      key = ScramblerSeed;
    end else begin
      key = key_q;
    end
  end

  // SLOT COUNTING
  always_comb begin
    wr_en_o            = 1'b0;
    wr_addr_o          = pos_new[EbufAddrW-1:0];
    wr_entry_o.data    = flit_q ^ key;
    wr_entry_o.tag     = '{frame: frame_q, slot: slot_new};
    wr_entry_o.data_ok = good_data;
    pos_next_o         = pos_q;

    if (sync_flit) begin
      wr_en_o = guard_ok;
      wr_entry_o.tag.frame = ctrl.frame[TagFrameW-1:0];
      wr_entry_o.tag.slot = (ctrl.kind == CtrlMarker) ? '0 : SlotW'({ctrl.subframe, PosW'(0)});
    end else if (park) begin
      wr_en_o = guard_ok;
      wr_entry_o.tag = '{frame: frame_q + 1'b1, slot: '0};
    end else if (infer) begin
      wr_en_o = guard_ok;
      wr_entry_o.tag.frame = frame_q + 1'b1;
    end else if (slot_flit) begin
      wr_en_o = guard_ok;
    end

    if (wr_en_o) begin
      pos_next_o = pos_new;
    end
  end

  assign crc_count_next_o = crc_count_q + CrcCountW'(crc_failed);

  always_ff @(posedge rx_clk_i) begin
    if (!rx_rst_ni) begin
      framed_q     <= 1'b0;
      frame_q      <= '0;
      slot_q       <= '0;
      pos_q        <= '0;
      toggle_q     <= 1'b0;
      hold_q       <= '0;
      crc_count_q  <= '0;
      key_q        <= ScramblerFirst;
      parked_q     <= 1'b0;
      parked_pos_q <= '0;
    end else begin
      pos_q       <= pos_next_o;
      crc_count_q <= crc_count_next_o;

      if (!flit_sync_q) begin
        framed_q <= 1'b0;
        parked_q <= 1'b0;
      end else if (sync_flit) begin
        framed_q <= guard_ok;
        parked_q <= 1'b0;
        frame_q <= ctrl.frame[TagFrameW-1:0];
        slot_q <= wr_entry_o.tag.slot;
        key_q <= ScramblerFirst;
        toggle_q <= ~toggle_q;
        hold_q <= '{
            kind: ctrl.kind,
            frame: ctrl.frame,
            state: ctrl.state,
            subframe: ctrl.subframe,
            base_valid: guard_ok,
            base: pos_new,
            seen: 1'b1
        };
      end else if (park) begin
        framed_q     <= guard_ok;
        parked_q     <= guard_ok;
        parked_pos_q <= pos_new;
      end else if (in_tail & (failed | good_data) & ~infer) begin
        framed_q <= 1'b0;
        parked_q <= 1'b0;
      end else if (infer) begin
        framed_q <= guard_ok;
        parked_q <= 1'b0;
        frame_q <= frame_q + 1'b1;
        slot_q <= slot_new;
        key_q <= scrambler_step(key);
        toggle_q <= ~toggle_q;
        hold_q <= '{
            kind: CtrlMarker,
            frame: hold_q.frame + 1'b1,
            state: hold_q.state,
            subframe: '0,
            base_valid: 1'b1,
            base: parked_pos_q,
            seen: 1'b0
        };
      end else if (slot_flit) begin
        framed_q <= guard_ok;
        slot_q   <= slot_new;
        key_q    <= scrambler_step(key);
      end else if (slack_flit) begin
        parked_q <= 1'b0;
      end
    end
  end

  assign marker_toggle_o = toggle_q;
  assign marker_hold_o   = hold_q;
  assign in_sync_o       = state_q == AlignSync;

endmodule
