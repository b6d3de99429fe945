// Command-phase records, source-congruent exchange, agreed streams and interrupts.
module ldr_scx
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,

    ldr_time_if.dst   tbase,
    ldr_cmd_if.scx    cmd,
    ldr_local_if.scx  own,
    ldr_fstat_if.dst  fstat,
    ldr_regcfg_if.dst regcfg,
    ldr_agree_if.scx  agree,
    ldr_sstat_if.scx  sstat,
    ldr_axis_if.dst   s_axis,
    ldr_axis_if.src   m_axis,

    input  logic [IrqW-1:0] irq_req_i,
    output logic [IrqW-1:0] irq_agreed_o
);

  localparam int unsigned NumSlots = FrameCycles - 1;
  localparam int unsigned WordIdxW = $clog2(RecordWords);
  localparam int unsigned VoteSlot = CmdDeliverySlot - 1;
  localparam int unsigned LastRxSlot = Cmd2First + Cmd2Slots - 1 + ReleaseDelay + 1;

  typedef logic [RecordWords-1:0][PayloadW-1:0] words_t;
  typedef logic [SlotW-1:0] slot_t;

  // RECORD WORDS
  // Word w of a record is bits 32w+31 .. 32w of the layout. The health word is packed from
  // its low 32 bits, so the conversion holds whether or not health_t carries extra spare bits.
  function automatic words_t record_words(input record_t rec);
    words_t words;
    words[4:0] = rec[5*PayloadW-1:0];
    words[5]   = rec.command;
    words[6]   = rec.health[PayloadW-1:0];
    words[7]   = rec.report;
    words[9:8] = rec.settings;
    return words;
  endfunction

  function automatic record_t words_record(input words_t words);
    record_t rec;
    rec = DefaultRecord;
    rec[5*PayloadW-1:0] = words[4:0];
    rec.command = words[5];
    rec.health[PayloadW-1:0] = words[6];
    rec.report = words[7];
    rec.settings = words[9:8];
    return rec;
  endfunction

  if (Cmd1Slots != RecordWords || Cmd2Slots != 2 * RecordWords) begin : g_bad_layout
    $fatal(1, "command slots do not hold one record per round-1 pass and two per round-2 pass");
  end

  if (LastRxSlot >= VoteSlot || CmdDeliverySlot >= NumSlots) begin : g_bad_delivery
    $fatal(1, "delivery slot before the last round-2 word or outside the frame");
  end

  // FRAME STATE
  // Nothing is delivered in a frame whose slot 0 was not seen since reset.
  logic frame_ok_q;
  logic at_vote;

  assign at_vote = tbase.active & (tbase.slot == slot_t'(VoteSlot)) & frame_ok_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_ok_q <= 1'b0;
    end else if (tbase.frame_edge) begin
      frame_ok_q <= 1'b1;
    end
  end

  // STREAMS
  logic    [StreamWordsPerRecord-1:0]            take_valid;
  logic    [StreamWordsPerRecord-1:0][DataW-1:0] take_data;
  logic    [StreamWordsPerRecord-1:0][StrbW-1:0] take_keep;
  logic    [StreamWordsPerRecord-1:0]            take_last;
  logic                                          deliver_q;
  record_t [         NumChannels-1:0]            agreed_q;

  ldr_scx_stream u_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .active_i     (tbase.active),
      .cluster_run_i(fstat.cluster_run),
      .restart_i    (fstat.restart),
      .take_i       (tbase.frame_edge),
      .take_valid_o (take_valid),
      .take_data_o  (take_data),
      .take_keep_o  (take_keep),
      .take_last_o  (take_last),
      .deliver_i    (agree.valid),
      .exclude_i    (fstat.exclude),
      .agreed_i     (agreed_q),
      .drop_count_o (sstat.drop_count),
      .s_axis       (s_axis),
      .m_axis       (m_axis)
  );

  // OWN RECORD
  record_t rec_new;
  record_t own_rec_q;

  always_comb begin
    rec_new = DefaultRecord;
    rec_new.data0 = take_data[0];
    rec_new.data1 = take_data[1];
    rec_new.valid0 = take_valid[0];
    rec_new.valid1 = take_valid[1];
    rec_new.last0 = take_last[0];
    rec_new.last1 = take_last[1];
    rec_new.keep0 = take_keep[0];
    rec_new.keep1 = take_keep[1];
    rec_new.irq = irq_req_i;
    rec_new.command = own.command;
    rec_new.health = own.health;
    rec_new.report = own.report;
    rec_new.settings = regcfg.own_settings;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_rec_q <= DefaultRecord;
    end else if (tbase.frame_edge) begin
      own_rec_q <= rec_new;
    end
  end

  // RECEIVE
  // A lost word is stored as the default record's word. Copies are cleared at slot 0 so
  // that a slot never released this frame votes as lost.
  words_t [NumLinks-1:0]      direct_q;
  words_t [NumLinks-1:0][1:0] relayed_q;
  logic                       rx_cmd1;
  logic                       rx_cmd2;
  slot_t                      rx_off2;
  logic   [WordIdxW-1:0]      rx_word_idx1;
  logic   [WordIdxW-1:0]      rx_word_idx2;
  logic                       rx_pos2;

  assign rx_cmd1 = tbase.active & cmd.rx_valid & (cmd.rx_kind == SlotCmd1);
  assign rx_cmd2 = tbase.active & cmd.rx_valid & (cmd.rx_kind == SlotCmd2);
  assign rx_off2 = cmd.rx_slot - slot_t'(Cmd2First);
  assign rx_word_idx1 = WordIdxW'(cmd.rx_slot - slot_t'(Cmd1First));
  assign rx_pos2 = rx_off2 >= slot_t'(RecordWords);
  assign rx_word_idx2 = WordIdxW'(rx_pos2 ? rx_off2 - slot_t'(RecordWords) : rx_off2);

  for (genvar l = 0; l < NumLinks; l++) begin : g_rx
    logic [PayloadW-1:0] word_in;

    assign word_in = cmd.rx_ok[l] ? cmd.rx_word[l] : '0;

    always_ff @(posedge clk_i) begin
      if (tbase.frame_edge) begin
        direct_q[l]  <= '0;
        relayed_q[l] <= '0;
      end else if (rx_cmd1) begin
        direct_q[l][rx_word_idx1] <= word_in;
      end else if (rx_cmd2) begin
        relayed_q[l][rx_pos2][rx_word_idx2] <= word_in;
      end
    end
  end

  // LOST COPIES
  logic [NumLinks-1:0] lost_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (tbase.active) begin
      lost_q <= {NumLinks{cmd.rx_valid}} & ~cmd.rx_ok;
    end
  end

  assign agree.lost = lost_q & {NumLinks{tbase.active}};

  // RELAY AND VOTE
  words_t [NumLinks-1:0][1:0] relay;
  words_t [NumChannels-1:0] voted;

  ldr_scx_vote #(
      .WordW   (PayloadW),
      .NumWords(RecordWords)
  ) u_vote (
      .channel_id_i(channel_id_i),
      .own_i       (record_words(own_rec_q)),
      .direct_i    (direct_q),
      .relayed_i   (relayed_q),
      .relay_o     (relay),
      .agreed_o    (voted)
  );

  // TRANSMIT
  // The word of the next transmit slot is registered one active cycle ahead. Round-1 word 0
  // leaves in slot 1, so it comes from the record being built in slot 0.
  logic   [NumLinks-1:0][PayloadW-1:0] tx_word_q;
  logic   [NumLinks-1:0][PayloadW-1:0] tx_next;
  slot_t                               next_slot;
  slot_t                               next_off1;
  slot_t                               next_off2;
  logic   [WordIdxW-1:0]               next_word_idx1;
  logic   [WordIdxW-1:0]               next_word_idx2;
  logic                                next_pos2;
  words_t                              own_words;

  assign next_slot = tbase.slot + 1'b1;
  assign next_off1 = next_slot - slot_t'(Cmd1First);
  assign next_off2 = next_slot - slot_t'(Cmd2First);
  assign next_word_idx1 = next_off1[WordIdxW-1:0];
  assign next_pos2 = next_off2 >= slot_t'(RecordWords);
  assign next_word_idx2 = WordIdxW'(next_pos2 ? next_off2 - slot_t'(RecordWords) : next_off2);
  assign own_words = record_words(own_rec_q);

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      if (next_off1 < slot_t'(Cmd1Slots)) begin
        tx_next[l] = (next_word_idx1 == '0) ? rec_new[PayloadW-1:0] : own_words[next_word_idx1];
      end else if (next_off2 < slot_t'(Cmd2Slots)) begin
        tx_next[l] = relay[l][next_pos2][next_word_idx2];
      end else begin
        tx_next[l] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_word_q <= '0;
    end else if (tbase.active) begin
      tx_word_q <= tx_next;
    end
  end

  assign cmd.tx_word = tx_word_q;

  // DELIVERY
  // The vote is registered in the slot before delivery, with the interrupt word, so that
  // both are in place in the active cycle of CmdDeliverySlot.
  record_t [NumChannels-1:0] voted_rec;
  logic    [       IrqW-1:0] irq_vote;
  logic    [       IrqW-1:0] irq_q;

  always_comb begin
    irq_vote = '0;
    for (int s = 0; s < NumChannels; s++) begin
      voted_rec[s] = words_record(voted[s]);
      if (!fstat.exclude[s]) begin
        irq_vote |= voted_rec[s].irq & regcfg.irq_enable[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      agreed_q  <= {NumChannels{DefaultRecord}};
      deliver_q <= 1'b0;
    end else if (tbase.active) begin
      deliver_q <= at_vote;
      if (at_vote) begin
        agreed_q <= voted_rec;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || fstat.restart || !fstat.cluster_run) begin
      irq_q <= '0;
    end else if (at_vote) begin
      irq_q <= irq_vote;
    end
  end

  assign agree.valid = deliver_q & tbase.active;
  assign agree.rec = agreed_q;
  // The reset input gates the outputs from the first reset cycle, before the registers clear.
  assign irq_agreed_o = irq_q & {IrqW{rst_ni & fstat.cluster_run}};
  assign sstat.irq_agreed = irq_agreed_o;
  assign sstat.deliver = agree.valid;

  // Time-base, fault-state and configuration members the exchange does not read.
  logic unused_inputs;
  assign unused_inputs = ^{
    tbase.frame,
    tbase.running,
    tbase.started,
    tbase.tx_ctrl,
    tbase.tx_state,
    tbase.tx_subframe,
    fstat.adopted,
    fstat.rebuild_active,
    fstat.rebuild_target,
    fstat.rebuild_progress,
    fstat.rebuild_failed,
    fstat.cmd_busy,
    fstat.cmd_seq,
    fstat.cmd_failed,
    fstat.start_state,
    fstat.ev_exclude,
    fstat.ev_include,
    fstat.ev_rebuild_done,
    fstat.ev_cmd_done,
    regcfg.link_comp,
    regcfg.narrow_band,
    regcfg.scrub_en,
    regcfg.scrub_period,
    regcfg.rebuild_rate,
    regcfg.accuse_threshold,
    regcfg.accuse_threshold_next,
    regcfg.accuse_window,
    regcfg.cmd_watchdog,
    regcfg.start_watchdog,
    regcfg.cmd_write,
    regcfg.cmd_word
  };

endmodule
