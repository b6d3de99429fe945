// Bound assertions of the fault policy.
module ldr_fault_chk
  import ldr_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   init_busy_i,
    input logic                   active_i,
    input logic                   frame_edge_i,
    input logic                   running_i,
    input logic                   edge_load_i,
    input logic                   res_valid_i,
    input logic                   res_expected_i,
    input logic [NumChannels-1:0] exclude_i,
    input logic                   adopted_i,
    input logic                   cluster_run_i,
    input logic                   hold_i,
    input logic                   rebuild_active_i,
    input logic [      ChanW-1:0] rebuild_target_i,
    input logic [            7:0] rebuild_progress_i,
    input logic                   rebuild_failed_i,
    input logic                   rebuild_wb_lost_i,
    input logic [            1:0] start_state_i,
    input logic                   restart_i,
    input logic                   ev_exclude_i,
    input logic                   ev_include_i,
    input logic                   ev_rebuild_done_i,
    input logic                   ev_cmd_done_i,
    input logic                   rebuild_start_i
);

  localparam int unsigned StateW = NumChannels + 4 + ChanW + 8 + 1 + 1 + 2;

  // HISTORY
  logic [StateW-1:0] state;
  logic [StateW-1:0] state_q;
  logic              may_change_q;  // reset, not locked or an edge load in the last cycle
  logic              locked_q;
  logic              locked;

  assign state = {
    exclude_i,
    adopted_i,
    cluster_run_i,
    hold_i,
    rebuild_active_i,
    rebuild_target_i,
    rebuild_progress_i,
    rebuild_failed_i,
    rebuild_wb_lost_i,
    start_state_i
  };

  assign locked = running_i && !init_busy_i;

  always_ff @(posedge clk_i) begin
    state_q <= state;
    may_change_q <= !rst_ni || !locked || edge_load_i;
    locked_q <= rst_ni && locked;
  end

  // CHECK TERMS
  logic any_event;
  logic events_ok;
  logic edge_ok;
  logic run_ok;
  logic joined_ok;
  logic start_ok;
  logic res_ok;

  assign any_event = restart_i | ev_exclude_i | ev_include_i | ev_rebuild_done_i | ev_cmd_done_i
      | rebuild_start_i;
  assign events_ok = !any_event || frame_edge_i;
  assign edge_ok = may_change_q || state == state_q;
  assign run_ok = !cluster_run_i || (adopted_i && !hold_i && locked_q);
  assign joined_ok = start_state_i != 2'd2 || (hold_i && !cluster_run_i);
  assign start_ok = !rebuild_start_i || (rebuild_active_i && exclude_i[rebuild_target_i]);
  assign res_ok = !active_i || res_valid_i == res_expected_i;

  // ASSERTIONS
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_events : assert (events_ok);
      a_run : assert (run_ok);
      a_edge : assert (edge_ok);
      a_joined : assert (joined_ok);
      a_start : assert (start_ok);
    end
  end
`else
  a_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) events_ok)
  else $error("fault event outside slot 0");

  a_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $past(
      locked
  ) && !$past(
      edge_load_i
  ) |-> $stable(
      state
  ))
  else $error("agreed fault state changed away from a frame edge");

  a_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cluster_run_i |-> adopted_i && !hold_i && $past(
      locked
  ))
  else $error("cluster runs while not adopted, held or locked");

  a_joined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) joined_ok)
  else $error("late joiner not held");

  a_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ok)
  else $error("rebuild start without an active pass of an excluded channel");

  // The share array, the schedule and the decoder must deliver every read at this latency.
  a_res_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_ok)
  else $error("decoded word without a matching share request");
`endif

  // Each build reads only some of the terms.
  logic unused_terms;
  assign unused_terms = ^{edge_ok, run_ok, res_ok, state_q, may_change_q, locked_q, active_i};

endmodule

bind ldr_fault ldr_fault_chk u_fault_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_busy_i       (init_busy_i),
    .active_i          (tbase.active),
    .frame_edge_i      (tbase.frame_edge),
    .running_i         (tbase.running),
    .edge_load_i       (edge_load),
    .res_valid_i       (res.valid),
    .res_expected_i    (res_expected),
    .exclude_i         (fstat.exclude),
    .adopted_i         (fstat.adopted),
    .cluster_run_i     (fstat.cluster_run),
    .hold_i            (pol_q.hold),
    .rebuild_active_i  (fstat.rebuild_active),
    .rebuild_target_i  (fstat.rebuild_target),
    .rebuild_progress_i(fstat.rebuild_progress),
    .rebuild_failed_i  (fstat.rebuild_failed),
    .rebuild_wb_lost_i (fstat.rebuild_wb_lost),
    .start_state_i     (fstat.start_state),
    .restart_i         (fstat.restart),
    .ev_exclude_i      (fstat.ev_exclude),
    .ev_include_i      (fstat.ev_include),
    .ev_rebuild_done_i (fstat.ev_rebuild_done),
    .ev_cmd_done_i     (fstat.ev_cmd_done),
    .rebuild_start_i   (rebuild.start)
);
