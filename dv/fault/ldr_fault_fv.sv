// Two fault policies with the same agreed inputs and free local inputs.
module ldr_fault_fv
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = MinFrameCycles,
    parameter int unsigned WordsLog2   = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ChanW-1:0] channel_id_i,
    input logic             init_busy_i,
    input logic             check_i,       // simulation only, high once reset was applied

    // SHARED: TIME BASE, RECORDS, CONFIGURATION, REBUILD STATUS
    input logic                        active_i,
    input logic      [      SlotW-1:0] slot_i,
    input logic      [  FrameNumW-1:0] frame_i,
    input logic                        frame_edge_i,
    input logic                        running_i,
    input logic                        agree_valid_i,
    input record_t   [NumChannels-1:0] agree_rec_i,
    input logic                        scrub_en_i,
    input logic      [            1:0] scrub_period_i,
    input logic      [  ErrCountW-1:0] accuse_threshold_i,
    input logic      [  ErrCountW-1:0] accuse_threshold_next_i,
    input logic      [            3:0] accuse_window_i,
    input logic      [            7:0] cmd_watchdog_i,
    input logic      [            7:0] start_watchdog_i,
    input logic                        cmd_write_i,
    input cmd_word_t                   cmd_word_i,
    input logic                        rebuild_busy_i,
    input logic                        rebuild_done_i,
    input logic                        rebuild_error_i,
    input logic      [            7:0] rebuild_progress_i,
    input logic                        rebuild_lost_i,

    // LOCAL, ONE SET PER INSTANCE
    input logic       [1:0]                                  res_valid_i,
    input cw_status_e [1:0][NumCodewords-1:0]                res_status_i,
    input logic       [1:0][NumCodewords-1:0][    ChanW-1:0] res_bad_chan_i,
    input logic       [1:0][NumCodewords-1:0][    SyndW-1:0] res_syndrome_i,
    input logic       [1:0][    NumLinks-1:0]                rd_valid_i,
    input logic       [1:0][    NumLinks-1:0][WordAddrW-1:0] rd_addr_i,
    input logic       [1:0][      GroupW-1:0]                proc_rd_group_i,
    input logic       [1:0][    NumLinks-1:0]                crc_error_i,
    input logic       [1:0][    NumLinks-1:0]                missing_i,
    input logic       [1:0][    NumLinks-1:0]                agree_lost_i,
    input logic       [1:0][           2:0]                  wb_lost_i
);

  localparam int unsigned StatusW = NumChannels + 1 + 1 + 1 + ChanW + 8 + 1 + 1 + 1 + 8 + 1 + 2
      + 5 + 1 + ChanW;

  logic [1:0][StatusW-1:0] status;

  for (genvar i = 0; i < 2; i++) begin : g_copy
    logic                   rebuild_start;
    logic [      ChanW-1:0] rebuild_target;
    logic [NumChannels-1:0] exclude;
    logic                   adopted;
    logic                   cluster_run;
    logic                   rebuild_active;
    logic [      ChanW-1:0] rebuild_target_state;
    logic [            7:0] rebuild_progress;
    logic                   rebuild_failed;
    logic                   rebuild_wb_lost;
    logic                   cmd_busy;
    logic [            7:0] cmd_seq;
    logic                   cmd_failed;
    logic [            1:0] start_state;
    logic                   restart;
    logic                   ev_exclude;
    logic                   ev_include;
    logic                   ev_rebuild_done;
    logic                   ev_cmd_done;

    /* verilator lint_off PINCONNECTEMPTY */
    // the record fields of each copy are local and not compared
    ldr_fault_wrap #(
        .FrameCycles(FrameCycles),
        .WordsLog2  (WordsLog2)
    ) u_wrap (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .channel_id_i          (channel_id_i),
        .init_busy_i           (init_busy_i),
        .active_i              (active_i),
        .slot_i                (slot_i),
        .frame_i               (frame_i),
        .frame_edge_i          (frame_edge_i),
        .running_i             (running_i),
        .res_valid_i           (res_valid_i[i]),
        .res_status_i          (res_status_i[i]),
        .res_bad_chan_i        (res_bad_chan_i[i]),
        .res_syndrome_i        (res_syndrome_i[i]),
        .rd_valid_i            (rd_valid_i[i]),
        .rd_addr_i             (rd_addr_i[i]),
        .proc_rd_group_i       (proc_rd_group_i[i]),
        .crc_error_i           (crc_error_i[i]),
        .missing_i             (missing_i[i]),
        .agree_valid_i         (agree_valid_i),
        .agree_rec_i           (agree_rec_i),
        .agree_lost_i          (agree_lost_i[i]),
        .scrub_en_i            (scrub_en_i),
        .scrub_period_i        (scrub_period_i),
        .accuse_threshold_i    (accuse_threshold_i),
        .accuse_threshold_next_i(accuse_threshold_next_i),
        .accuse_window_i       (accuse_window_i),
        .cmd_watchdog_i        (cmd_watchdog_i),
        .start_watchdog_i      (start_watchdog_i),
        .cmd_write_i           (cmd_write_i),
        .cmd_word_i            (cmd_word_i),
        .rebuild_busy_i        (rebuild_busy_i),
        .rebuild_done_i        (rebuild_done_i),
        .rebuild_error_i       (rebuild_error_i),
        .rebuild_progress_i    (rebuild_progress_i),
        .rebuild_lost_i        (rebuild_lost_i),
        .wb_lost_i             (wb_lost_i[i]),
        .rebuild_start_o       (rebuild_start),
        .rebuild_target_o      (rebuild_target),
        .own_health_o          (),
        .own_report_o          (),
        .own_command_o         (),
        .exclude_o             (exclude),
        .adopted_o             (adopted),
        .cluster_run_o         (cluster_run),
        .rebuild_active_o      (rebuild_active),
        .rebuild_target_state_o(rebuild_target_state),
        .rebuild_progress_o    (rebuild_progress),
        .rebuild_failed_o      (rebuild_failed),
        .rebuild_wb_lost_o     (rebuild_wb_lost),
        .cmd_busy_o            (cmd_busy),
        .cmd_seq_o             (cmd_seq),
        .cmd_failed_o          (cmd_failed),
        .start_state_o         (start_state),
        .restart_o             (restart),
        .ev_exclude_o          (ev_exclude),
        .ev_include_o          (ev_include),
        .ev_rebuild_done_o     (ev_rebuild_done),
        .ev_cmd_done_o         (ev_cmd_done)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign status[i] = {
      exclude,
      adopted,
      cluster_run,
      rebuild_active,
      rebuild_target_state,
      rebuild_progress,
      rebuild_failed,
      rebuild_wb_lost,
      cmd_busy,
      cmd_seq,
      cmd_failed,
      start_state,
      restart,
      ev_exclude,
      ev_include,
      ev_rebuild_done,
      ev_cmd_done,
      rebuild_start,
      rebuild_target
    };
  end

  // PROPERTY
  // Both copies leave reset together, and from then on the status they show the cluster is
  // the same whatever their local errors.
`ifdef FORMAL
  logic first_q = 1'b1;

  always @(posedge clk_i) begin
    first_q <= 1'b0;
    if (first_q) begin
      assume (!rst_ni);
    end
    if (!first_q) begin
      a_same_status : assert (status[0] == status[1]);
    end
  end

  logic unused_check;
  assign unused_check = check_i;
`else
  a_same_status :
  assert property (@(posedge clk_i) check_i |-> status[0] == status[1])
  else $error("agreed status differs between copies: %h %h", status[0], status[1]);
`endif

endmodule
