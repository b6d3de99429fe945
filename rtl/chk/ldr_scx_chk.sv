// Bound assertions of the source-congruent exchange and its streams.
module ldr_scx_chk
  import ldr_pkg::*;
(
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 active_i,
    input logic       [               SlotW-1:0]                slot_i,
    input logic                                                 frame_edge_i,
    input logic                                                 frame_ok_i,
    input logic                                                 cluster_run_i,
    input logic                                                 restart_i,
    input logic                                                 rx_valid_i,
    input slot_kind_e                                           rx_kind_i,
    input logic       [               SlotW-1:0]                rx_slot_i,
    input logic       [            NumLinks-1:0][ PayloadW-1:0] tx_word_i,
    input logic       [            NumLinks-1:0]                lost_i,
    input logic                                                 agree_valid_i,
    input record_t    [         NumChannels-1:0]                agree_rec_i,
    input logic       [         NumChannels-1:0][ErrCountW-1:0] drop_count_i,
    input logic       [                IrqW-1:0]                irq_agreed_i,
    input logic       [                     1:0]                buf_count_i,
    input logic       [StreamWordsPerRecord-1:0]                take_valid_i,
    input logic       [                     4:0]                level_i,
    input logic                                                 s_tready_i,
    input logic                                                 m_tvalid_i,
    input logic                                                 m_tready_i,
    input logic       [               DataW-1:0]                m_tdata_i,
    input logic       [               StrbW-1:0]                m_tkeep_i,
    input logic                                                 m_tlast_i,
    input logic       [               ChanW-1:0]                m_tid_i
);

  localparam int unsigned RxLag = ReleaseDelay + 1;
  localparam int unsigned FifoDepth = 16;

  typedef logic [SlotW-1:0] slot_t;

  // COMMAND RECEIVE ALIGNMENT
  // Transmit slot n comes back from the schedule in the active cycle of local slot n + 24.
  logic rx_cmd;
  logic rx_kind_ok;
  logic rx_align_ok;

  assign rx_cmd = active_i & rx_valid_i;
  assign rx_kind_ok = (rx_kind_i == SlotCmd1 && rx_slot_i >= slot_t'(Cmd1First) &&
                       rx_slot_i < slot_t'(Cmd1First + Cmd1Slots)) ||
      (rx_kind_i == SlotCmd2 && rx_slot_i >= slot_t'(Cmd2First) &&
       rx_slot_i < slot_t'(Cmd2First + Cmd2Slots));
  assign rx_align_ok = slot_i == rx_slot_i + slot_t'(RxLag);

  // PREVIOUS CYCLE
  logic                                     prev_vote_q;
  logic                                     prev_deliver_q;
  logic                                     prev_restart_q;
  logic                                     prev_run_q;
  logic    [       IrqW-1:0]                prev_irq_q;
  logic    [NumChannels-1:0][ErrCountW-1:0] prev_drop_q;
  record_t [NumChannels-1:0]                prev_rec_q;
  logic                                     live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
    prev_vote_q <= active_i && slot_i == slot_t'(CmdDeliverySlot - 1);
    prev_deliver_q <= agree_valid_i;
    prev_restart_q <= restart_i;
    prev_run_q <= cluster_run_i;
    prev_irq_q <= irq_agreed_i;
    prev_drop_q <= drop_count_i;
    prev_rec_q <= agree_rec_i;
  end

  // OUTPUT STREAM HOLD
  // A word offered and refused in an active cycle is offered again in the next one.
  logic             m_wait_q;
  logic [DataW-1:0] m_data_q;
  logic [StrbW-1:0] m_keep_q;
  logic             m_last_q;
  logic [ChanW-1:0] m_tid_q;
  logic             m_hold_due;
  logic             m_hold_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      m_wait_q <= 1'b0;
    end else if (active_i) begin
      m_wait_q <= m_tvalid_i & ~m_tready_i;
    end
    if (active_i) begin
      m_data_q <= m_tdata_i;
      m_keep_q <= m_tkeep_i;
      m_last_q <= m_tlast_i;
      m_tid_q  <= m_tid_i;
    end
  end

  assign m_hold_due = active_i & m_wait_q & cluster_run_i & ~restart_i;
  assign m_hold_ok = m_tvalid_i && m_tdata_i == m_data_q && m_tkeep_i == m_keep_q &&
      m_tlast_i == m_last_q && m_tid_i == m_tid_q;

  // DROP COUNTS
  logic drop_ok;

  always_comb begin
    drop_ok = 1'b1;
    for (int s = 0; s < NumChannels; s++) begin
      if (drop_count_i[s] < prev_drop_q[s] ||
          (drop_count_i[s] != prev_drop_q[s] && !prev_deliver_q)) begin
        drop_ok = 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_rx_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_cmd |-> rx_kind_ok)
  else $error("command receive of slot %0d with kind %0d", rx_slot_i, rx_kind_i);

  a_rx_align :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_cmd |-> rx_align_ok)
  else $error("command receive of slot %0d at local slot %0d", rx_slot_i, slot_i);

  a_tx_round1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i &&
                   slot_i >= slot_t'(Cmd1First) && slot_i < slot_t'(Cmd1First + Cmd1Slots)
                   |-> tx_word_i[1] == tx_word_i[0] && tx_word_i[2] == tx_word_i[0])
  else $error("round-1 word differs between links in slot %0d", slot_i);

  a_lost_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_i != '0 |-> active_i)
  else $error("lost-copy pulse outside an active cycle");

  a_deliver_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) agree_valid_i |->
                   active_i && slot_i == slot_t'(CmdDeliverySlot))
  else $error("agree.valid in slot %0d", slot_i);

  a_deliver_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i && frame_ok_i &&
                   slot_i == slot_t'(CmdDeliverySlot) |-> agree_valid_i)
  else $error("no delivery in the delivery slot");

  a_rec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q && !prev_vote_q |->
                   agree_rec_i == prev_rec_q)
  else $error("agreed records moved outside the vote slot");

  a_irq_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cluster_run_i |-> irq_agreed_i == '0)
  else $error("agreed interrupts while the cluster is held");

  a_irq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q && prev_run_q && cluster_run_i &&
                   !prev_vote_q && !prev_restart_q |-> irq_agreed_i == prev_irq_q)
  else $error("agreed interrupts moved outside the delivery slot");

  a_s_tready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_tready_i ==
                   (active_i && cluster_run_i && buf_count_i < 2'd2))
  else $error("s_axis.tready with %0d buffered words", buf_count_i);

  a_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_valid_i != '0 |->
                   frame_edge_i && cluster_run_i &&
                   level_i <= 5'(FifoDepth - NumChannels * StreamWordsPerRecord))
  else $error("stream words taken with %0d words in the output FIFO", level_i);

  a_m_tvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_tvalid_i ==
                   (active_i && cluster_run_i && level_i != '0))
  else $error("m_axis.tvalid with %0d words in the output FIFO", level_i);

  a_m_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_hold_due |-> m_hold_ok)
  else $error("m_axis word withdrawn or changed before its handshake");

  a_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_i <= 5'(FifoDepth))
  else $error("output FIFO level %0d", level_i);

  a_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q && !prev_restart_q |-> drop_ok)
  else $error("drop count fell or moved outside a delivery");

endmodule

bind ldr_scx ldr_scx_chk u_scx_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active_i     (tbase.active),
    .slot_i       (tbase.slot),
    .frame_edge_i (tbase.frame_edge),
    .frame_ok_i   (frame_ok_q),
    .cluster_run_i(fstat.cluster_run),
    .restart_i    (fstat.restart),
    .rx_valid_i   (cmd.rx_valid),
    .rx_kind_i    (cmd.rx_kind),
    .rx_slot_i    (cmd.rx_slot),
    .tx_word_i    (cmd.tx_word),
    .lost_i       (agree.lost),
    .agree_valid_i(agree.valid),
    .agree_rec_i  (agree.rec),
    .drop_count_i (sstat.drop_count),
    .irq_agreed_i (irq_agreed_o),
    .buf_count_i  (u_stream.buf_count_q),
    .take_valid_i (u_stream.take_valid_o),
    .level_i      (u_stream.level_q),
    .s_tready_i   (s_axis.tready),
    .m_tvalid_i   (m_axis.tvalid),
    .m_tready_i   (m_axis.tready),
    .m_tdata_i    (m_axis.tdata),
    .m_tkeep_i    (m_axis.tkeep),
    .m_tlast_i    (m_axis.tlast),
    .m_tid_i      (m_axis.tid)
);
