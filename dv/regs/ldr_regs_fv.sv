// Proof harness of the register file with every input free after an initial reset.
module ldr_regs_fv
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = MinFrameCycles
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic    [      ChanW-1:0]                channel_id_i,
    input logic                                     active_i,
    input logic    [      SlotW-1:0]                slot_i,
    input logic    [  FrameNumW-1:0]                frame_i,
    input logic    [   ApbAddrW-1:0]                paddr_i,
    input logic                                     psel_i,
    input logic                                     penable_i,
    input logic                                     pwrite_i,
    input logic    [   ApbDataW-1:0]                pwdata_i,
    input logic    [            3:0]                pstrb_i,
    input logic    [            2:0]                pprot_i,
    input logic                                     agree_valid_i,
    input record_t [NumChannels-1:0]                agree_rec_i,
    input logic    [NumChannels-1:0]                exclude_i,
    input logic                                     adopted_i,
    input logic                                     cluster_run_i,
    input logic                                     rebuild_active_i,
    input logic    [      ChanW-1:0]                rebuild_target_i,
    input logic    [            7:0]                rebuild_progress_i,
    input logic                                     rebuild_failed_i,
    input logic                                     rebuild_wb_lost_i,
    input logic                                     cmd_busy_i,
    input logic    [            7:0]                cmd_seq_i,
    input logic                                     cmd_failed_i,
    input logic    [            1:0]                start_state_i,
    input logic                                     restart_i,
    input logic    [            3:0]                events_i,
    input logic    [NumChannels-1:0][ErrCountW-1:0] drop_count_i,
    input logic    [       IrqW-1:0]                irq_agreed_i,
    input logic                                     deliver_i
);

  logic                first_q = 1'b1;
  logic                active_q;
  logic                stopped_q;  // cluster in reset at the last active cycle
  logic                open_q;  // transfer selected and not answered at the last active cycle
  logic                pready;
  logic [ApbAddrW-1:0] paddr_q;
  logic                psel_q;
  logic                penable_q;
  logic                pwrite_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [         3:0] pstrb_q;
  logic [         2:0] pprot_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    active_q <= active_i;
    stopped_q <= !rst_ni || !cluster_run_i;
    open_q <= psel_i && !(penable_i && pready);
    paddr_q <= paddr_i;
    psel_q <= psel_i;
    penable_q <= penable_i;
    pwrite_q <= pwrite_i;
    pwdata_q <= pwdata_i;
    pstrb_q <= pstrb_i;
    pprot_q <= pprot_i;
  end

  // APB MASTER
  // The cluster moves only on active cycles, is held in reset by the cluster reset and keeps
  // a selected transfer's controls steady, PENABLE included once raised, until PREADY.
  logic held;
  logic steady;

  assign held = psel_i == psel_q && penable_i == penable_q;
  assign steady = paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q &&
      pstrb_i == pstrb_q && pprot_i == pprot_q;

  always @(posedge clk_i) begin
    if (first_q) begin
      assume (!rst_ni);
    end else if (!active_q) begin
      assume (held && steady);
    end else if (stopped_q) begin
      assume (!psel_i);
    end else if (open_q) begin
      assume (psel_i && steady && (penable_i || !penable_q));
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // outputs are read through the bound checker only
  ldr_regs_wrap #(
      .FrameCycles(FrameCycles)
  ) u_wrap (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .channel_id_i      (channel_id_i),
      .active_i          (active_i),
      .slot_i            (slot_i),
      .frame_i           (frame_i),
      .paddr_i           (paddr_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (),
      .pready_o          (pready),
      .pslverr_o         (),
      .agree_valid_i     (agree_valid_i),
      .agree_rec_i       (agree_rec_i),
      .exclude_i         (exclude_i),
      .adopted_i         (adopted_i),
      .cluster_run_i     (cluster_run_i),
      .rebuild_active_i  (rebuild_active_i),
      .rebuild_target_i  (rebuild_target_i),
      .rebuild_progress_i(rebuild_progress_i),
      .rebuild_failed_i  (rebuild_failed_i),
      .rebuild_wb_lost_i (rebuild_wb_lost_i),
      .cmd_busy_i        (cmd_busy_i),
      .cmd_seq_i         (cmd_seq_i),
      .cmd_failed_i      (cmd_failed_i),
      .start_state_i     (start_state_i),
      .restart_i         (restart_i),
      .events_i          (events_i),
      .drop_count_i      (drop_count_i),
      .irq_agreed_i      (irq_agreed_i),
      .deliver_i         (deliver_i),
      .link_comp_o       (),
      .own_settings_o    (),
      .scrub_en_o        (),
      .scrub_period_o    (),
      .rebuild_rate_o    (),
      .accuse_threshold_o(),
      .accuse_window_o   (),
      .cmd_watchdog_o    (),
      .start_watchdog_o  (),
      .narrow_band_o     (),
      .irq_enable_o      (),
      .cmd_write_o       (),
      .cmd_word_o        (),
      .irq_o             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
