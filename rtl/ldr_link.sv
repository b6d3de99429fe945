// One cross-channel link: flit transmit, receive delineation and the elastic buffer.
module ldr_link
  import ldr_pkg::*;
  import ldr_link_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rx_clk_i,
    input logic rx_rst_ni,

    ldr_time_if.dst      tbase,
    ldr_xtx_if.link      tx,
    ldr_xrx_if.link      rx,
    ldr_marker_if.link   marker,
    ldr_linkstat_if.link stat,

    output logic [FlitW-1:0] tx_data_o,
    input  logic             rx_valid_i,
    input  logic [FlitW-1:0] rx_data_i
);

  localparam int unsigned QuietW = $clog2(QuietFlits + 1);

  // TRANSMIT
  // After every core reset the line stays at zero for QuietFlits cycles, so that the peers
  // lose alignment even when the reset is shorter than their loss count.
  ctrl_payload_t                tx_ctrl_payload;
  ctrl_payload_t                tx_idle_payload;
  logic          [   FlitW-1:0] tx_data_q;
  logic          [PayloadW-1:0] tx_key;
  logic          [PayloadW-1:0] tx_key_q;
  logic          [  QuietW-1:0] quiet_q;

  assign tx_ctrl_payload = '{
          kind: tbase.tx_ctrl,
          frame: tbase.frame,
          state: tbase.tx_state,
          subframe: tbase.tx_subframe
      };
  assign tx_idle_payload = {CtrlIdle, tx_key[PayloadW-$bits(ctrl_kind_e)-1:0]};
  assign tx_key = (tbase.active && tbase.slot[PosW-1:0] == '0) ? ScramblerSeed : tx_key_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_key_q <= ScramblerSeed;
      quiet_q  <= QuietW'(QuietFlits);
    end else begin
      if (tbase.active || tbase.tx_ctrl == CtrlIdle) begin
        tx_key_q <= scrambler_step(tx_key);
      end
      if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || quiet_q != '0) begin
      tx_data_q <= '0;
    end else if (tbase.tx_ctrl == CtrlNone) begin
      tx_data_q <= make_flit(tx.payload ^ tx_key, 1'b0, tbase.slot[SlotCosetW-1:0]);
    end else if (tbase.tx_ctrl == CtrlIdle) begin
      tx_data_q <= make_flit(tx_idle_payload, 1'b1);
    end else begin
      tx_data_q <= make_flit(tx_ctrl_payload, 1'b1);
    end
  end

  assign tx_data_o = tx_data_q;

  // Time-base fields that the link does not need.
  logic unused_tbase;
  assign unused_tbase = ^{tbase.slot[SlotW-1:PosW], tbase.frame_edge, tbase.running, tbase.started};

  // RECEIVE HALF
  logic                         wr_en;
  logic         [EbufAddrW-1:0] wr_addr;
  ebuf_entry_t                  wr_entry;
  logic         [     PosW-1:0] rx_pos_next;
  logic         [     PosW-1:0] rx_release_pos;
  logic                         rx_marker_toggle;
  marker_hold_t                 rx_marker_hold;
  logic                         rx_in_sync;
  logic         [CrcCountW-1:0] rx_crc_count_next;

  ldr_link_rx #(
      .FrameCycles(FrameCycles)
  ) u_rx (
      .rx_clk_i        (rx_clk_i),
      .rx_rst_ni       (rx_rst_ni),
      .rx_valid_i      (rx_valid_i),
      .rx_data_i       (rx_data_i),
      .release_pos_i   (rx_release_pos),
      .wr_en_o         (wr_en),
      .wr_addr_o       (wr_addr),
      .wr_entry_o      (wr_entry),
      .pos_next_o      (rx_pos_next),
      .marker_toggle_o (rx_marker_toggle),
      .marker_hold_o   (rx_marker_hold),
      .in_sync_o       (rx_in_sync),
      .crc_count_next_o(rx_crc_count_next)
  );

  // ELASTIC BUFFER
  logic        [EbufAddrW-1:0] rd_addr;
  ebuf_entry_t                 rd_entry;

  ldr_link_ebuf u_ebuf (
      .wr_clk_i  (rx_clk_i),
      .wr_en_i   (wr_en),
      .wr_addr_i (wr_addr),
      .wr_entry_i(wr_entry),
      .rd_addr_i (rd_addr),
      .rd_entry_o(rd_entry)
  );

  // DOMAIN CROSSINGS
  logic [     PosW-1:0] written_count;
  logic [CrcCountW-1:0] crc_count;
  logic [     PosW-1:0] release_next;
  logic                 marker_rise;
  logic                 marker_fall;
  logic                 in_sync;

  ldr_sync_gray #(
      .Width(PosW)
  ) u_sync_written (
      .src_clk_i  (rx_clk_i),
      .src_rst_ni (rx_rst_ni),
      .src_count_i(rx_pos_next),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_count_o(written_count)
  );

  ldr_sync_gray #(
      .Width(CrcCountW)
  ) u_sync_crc (
      .src_clk_i  (rx_clk_i),
      .src_rst_ni (rx_rst_ni),
      .src_count_i(rx_crc_count_next),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_count_o(crc_count)
  );

  ldr_sync_gray #(
      .Width(PosW)
  ) u_sync_release (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_count_i(release_next),
      .dst_clk_i  (rx_clk_i),
      .dst_rst_ni (rx_rst_ni),
      .dst_count_o(rx_release_pos)
  );

  ldr_sync_half u_sync_marker (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(rx_marker_toggle),
      .rise_o(marker_rise),
      .fall_o(marker_fall)
  );

  ldr_sync_bit u_sync_aligned (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(rx_in_sync),
      .data_o(in_sync)
  );

  // MARKER ARRIVAL
  // The toggle is ignored for a few cycles after a core reset, while the synchronizer and
  // its edge detector fill, so that an old toggle level does not read as an arrival. A
  // marker inferred from a lost one gives its frame a base but is no arrival, because its
  // time is one flit late. The first of the two synchronizer outputs to change is the
  // arrival, and a falling-edge one marks it half a cycle earlier.
  logic          [PrimeW-1:0] prime_q;
  logic                       primed;
  logic                       toggle_seen_q;
  logic                       toggle_new;
  logic                       marker_new;
  logic                       arrive_q;
  logic                       early_q;
  ctrl_payload_t              marker_q;

  assign primed = prime_q == PrimeW'(PrimeCycles);
  assign toggle_new = (marker_rise ^ toggle_seen_q) | (marker_fall ^ toggle_seen_q);
  assign marker_new = primed & toggle_new &
      (rx_marker_hold.kind == CtrlMarker || rx_marker_hold.kind == CtrlBeacon);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prime_q       <= '0;
      toggle_seen_q <= 1'b0;
      arrive_q      <= 1'b0;
      early_q       <= 1'b0;
      marker_q      <= '0;
    end else begin
      if (!primed) begin
        prime_q       <= prime_q + 1'b1;
        toggle_seen_q <= marker_rise;
      end else if (toggle_new) begin
        toggle_seen_q <= ~toggle_seen_q;
      end
      arrive_q <= marker_new & rx_marker_hold.seen;
      early_q  <= marker_fall ^ toggle_seen_q;
      if (marker_new && rx_marker_hold.seen) begin
        marker_q <= '{
            kind: rx_marker_hold.kind,
            frame: rx_marker_hold.frame,
            state: rx_marker_hold.state,
            subframe: rx_marker_hold.subframe
        };
      end
    end
  end

  assign marker.arrive   = arrive_q;
  assign marker.early    = early_q;
  assign marker.kind     = marker_q.kind;
  assign marker.frame    = marker_q.frame;
  assign marker.state    = marker_q.state;
  assign marker.subframe = marker_q.subframe;
  assign marker.aligned  = in_sync;

  // FRAME BASES
  // Position of slot 0 for the two newest frames. A written count that moves by more than
  // a normal step means the receive side restarted, so both bases are dropped.
  logic [     PosW-1:0] written_seen_q;
  logic [     PosW-1:0] written_step;
  logic                 restart;
  logic                 cur_valid_q;
  logic [FrameNumW-1:0] cur_frame_q;
  logic [     PosW-1:0] cur_base_q;
  logic                 prev_valid_q;
  logic [FrameNumW-1:0] prev_frame_q;
  logic [     PosW-1:0] prev_base_q;
  logic                 same_frame;

  assign written_step = written_count - written_seen_q;
  assign restart = written_step > PosW'(StepLimit);
  assign same_frame = cur_valid_q & (cur_frame_q == rx_marker_hold.frame);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_seen_q <= '0;
      cur_valid_q    <= 1'b0;
      cur_frame_q    <= '0;
      cur_base_q     <= '0;
      prev_valid_q   <= 1'b0;
      prev_frame_q   <= '0;
      prev_base_q    <= '0;
    end else begin
      written_seen_q <= written_count;
      if (restart) begin
        cur_valid_q  <= 1'b0;
        prev_valid_q <= 1'b0;
      end else if (marker_new && rx_marker_hold.base_valid) begin
        cur_valid_q <= 1'b1;
        cur_frame_q <= rx_marker_hold.frame;
        cur_base_q  <= rx_marker_hold.base;
        if (!same_frame) begin
          prev_valid_q <= cur_valid_q;
          prev_frame_q <= cur_frame_q;
          prev_base_q  <= cur_base_q;
        end
      end
    end
  end

  // RELEASE
  logic                hit_new;
  logic                hit_cur;
  logic                hit_prev;
  logic                base_hit;
  logic [    PosW-1:0] rd_base;
  logic [    PosW-1:0] rd_pos;
  logic [    PosW-1:0] rd_age;
  logic                written;
  logic                covered;
  logic                tag_match;
  logic                release_ok;
  logic                release_missing;
  logic [PayloadW-1:0] rd_data_q;
  logic                rd_ok_q;
  logic                missing_q;

  // A marker seen in this cycle already names its frame base, so slot 0 is released as
  // early as a data slot.
  assign hit_new  = marker_new & rx_marker_hold.base_valid & (rx_marker_hold.frame == rx.rd_frame);
  assign hit_cur  = cur_valid_q & (cur_frame_q == rx.rd_frame);
  assign hit_prev = prev_valid_q & (prev_frame_q == rx.rd_frame);
  assign base_hit = hit_new | hit_cur | hit_prev;

  always_comb begin
    if (hit_new) begin
      rd_base = rx_marker_hold.base;
    end else if (hit_cur) begin
      rd_base = cur_base_q;
    end else begin
      rd_base = prev_base_q;
    end
  end
  assign rd_pos = rd_base + rx.rd_slot[PosW-1:0];
  assign rd_addr = rd_pos[EbufAddrW-1:0];

  // The entry is trusted only when the synchronized written count, the position of the
  // newest write, covers it and has not moved so far past it that it could be rewritten.
  assign rd_age = written_count - rd_pos;
  assign written = rd_age < PosW'(ReadWindow);
  assign covered = rx.rd_en & tbase.active & base_hit & written & ~restart;

  assign tag_match = rd_entry.tag == ebuf_tag_t'{
          frame: rx.rd_frame[TagFrameW-1:0],
          slot: rx.rd_slot
      };
  assign release_ok = covered & tag_match & rd_entry.data_ok;
  assign release_missing = rx.rd_en & tbase.active & ~(covered & tag_match);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
      rd_ok_q   <= 1'b0;
      missing_q <= 1'b0;
    end else begin
      missing_q <= release_missing;
      if (tbase.active) begin
        rd_data_q <= covered ? rd_entry.data : '0;
        rd_ok_q   <= release_ok;
      end
    end
  end

  assign rx.rd_data = rd_data_q;
  assign rx.rd_ok   = rd_ok_q;

  // RELEASE POINTER
  // The pointer published to the receive side steps by one per cycle towards the position
  // after the newest covered release, so its Gray code changes one bit at a time.
  logic [PosW-1:0] release_target_q;
  logic [PosW-1:0] release_pos_q;
  logic [PosW-1:0] release_gap;

  assign release_gap = release_target_q - release_pos_q;

  always_comb begin
    release_next = release_pos_q;
    if (release_gap != '0) begin
      if (release_gap[PosW-1]) begin
        release_next = release_pos_q - 1'b1;
      end else begin
        release_next = release_pos_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      release_target_q <= '0;
      release_pos_q    <= '0;
    end else begin
      release_pos_q <= release_next;
      if (!cur_valid_q && !prev_valid_q) begin
        release_target_q <= written_count;
      end else if (covered) begin
        release_target_q <= rd_pos + 1'b1;
      end else if (rx.rd_en && tbase.active && !base_hit) begin
        release_target_q <= written_count;
      end
    end
  end

  // LINK STATUS
  // A receive reset moves the error count back to zero. A jump larger than the errors that
  // can pile up in a few cycles is taken as such a restart and produces no pulses.
  logic [CrcCountW-1:0] crc_seen_q;
  logic [CrcCountW-1:0] crc_step;
  logic                 crc_error_q;

  assign crc_step = crc_count - crc_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_seen_q  <= '0;
      crc_error_q <= 1'b0;
    end else begin
      crc_error_q <= 1'b0;
      if (!primed || crc_step > CrcCountW'(CrcStepLimit)) begin
        crc_seen_q <= crc_count;
      end else if (crc_step != '0) begin
        crc_seen_q  <= crc_seen_q + 1'b1;
        crc_error_q <= 1'b1;
      end
    end
  end

  assign stat.aligned   = in_sync;
  assign stat.crc_error = crc_error_q;
  assign stat.missing   = missing_q;

endmodule
