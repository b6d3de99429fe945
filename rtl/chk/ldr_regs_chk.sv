// Bound assertions of the register file's APB handshake, commit and error rules.
module ldr_regs_chk
  import ldr_pkg::*;
#(
    parameter int unsigned FrameCycles = FrameCyclesFull,
    parameter int unsigned ConfigW = 1,
    parameter int unsigned LinkW = 1,
    parameter int unsigned IrqStatusW = IrqW + 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       active_i,
    input logic      [     SlotW-1:0] slot_i,
    input logic                       cluster_run_i,
    input logic                       restart_i,
    input logic                       psel_i,
    input logic                       penable_i,
    input logic                       pwrite_i,
    input logic                       pready_i,
    input logic                       pslverr_i,
    input logic      [  ApbDataW-1:0] prdata_i,
    input logic      [   ConfigW-1:0] shadow_i,
    input logic      [   ConfigW-1:0] committed_i,
    input logic      [   2*LinkW-1:0] link_i,         // LINK_COMP shadow and committed
    input logic                       agree_valid_i,
    input settings_t                  next_i,         // vote of this frame's delivery
    input settings_t                  agreed_i,
    input logic      [  ApbDataW-1:0] cmd_i,
    input logic                       cmd_write_i,
    input logic      [IrqStatusW-1:0] irq_status_i,
    input logic      [IrqStatusW-1:0] irq_enable_i,
    input logic                       irq_i
);

  localparam int unsigned WaitStates = 2;
  localparam int unsigned LastSlot = FrameCycles - 2;

  // ACCESS-PHASE CYCLES
  // wait_q counts the active cycles of the current access phase that ended without PREADY
  // while the cluster ran.
  logic [1:0] wait_q;
  logic       access;
  logic       live;

  assign access = psel_i & penable_i;
  assign live   = active_i & cluster_run_i & ~restart_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (active_i) begin
      if (!live || !access || pready_i) begin
        wait_q <= '0;
      end else if (wait_q != 2'(WaitStates)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // PREVIOUS CYCLE
  logic                       prev_reset_q;
  logic                       prev_active_q;
  logic                       prev_write_q;  // handshake of a write without PSLVERR
  logic                       prev_restart_q;
  logic                       prev_stopped_q;  // active cycle with the cluster in reset
  logic                       prev_run_q;
  logic                       prev_last_slot_q;
  logic      [   ConfigW-1:0] prev_shadow_q;
  logic      [   ConfigW-1:0] prev_committed_q;
  logic      [   2*LinkW-1:0] prev_link_q;
  logic                       prev_deliver_q;
  settings_t                  prev_next_q;
  settings_t                  prev_agreed_q;
  logic      [  ApbDataW-1:0] prev_cmd_q;
  logic      [  ApbDataW-1:0] prev_prdata_q;
  logic      [IrqStatusW-1:0] prev_status_q;
  logic      [IrqStatusW-1:0] prev_enable_q;
  logic                       prev_irq_q;

  always_ff @(posedge clk_i) begin
    prev_reset_q <= !rst_ni;
    prev_active_q <= active_i;
    prev_write_q <= active_i & pready_i & pwrite_i & ~pslverr_i;
    prev_restart_q <= active_i & restart_i;
    prev_stopped_q <= active_i & ~cluster_run_i;
    prev_run_q <= cluster_run_i;
    prev_last_slot_q <= active_i && slot_i == SlotW'(LastSlot);
    prev_shadow_q <= shadow_i;
    prev_committed_q <= committed_i;
    prev_link_q <= link_i;
    prev_deliver_q <= active_i & agree_valid_i;
    prev_next_q <= next_i;
    prev_agreed_q <= agreed_i;
    prev_cmd_q <= cmd_i;
    prev_prdata_q <= prdata_i;
    prev_status_q <= irq_status_i;
    prev_enable_q <= irq_enable_i;
    prev_irq_q <= irq_i;
  end

  // CHECK TERMS
  // Each term is one expression, so the formal build can use it directly.
  logic ready_ok;
  logic wait_ok;
  logic error_data_ok;
  logic cmd_pulse_ok;
  logic written_ok;
  logic cleared_ok;
  logic commit_ok;
  logic hold_ok;
  logic vote_ok;
  logic link_kept_ok;
  logic vote_changed;
  logic changed;
  logic cleared;
  logic committed_changed;
  logic moved;

  assign changed = shadow_i != prev_shadow_q || cmd_i != prev_cmd_q ||
      irq_enable_i != prev_enable_q;
  assign cleared = |(prev_status_q & ~irq_status_i);
  assign committed_changed = committed_i != prev_committed_q || agreed_i != prev_agreed_q;
  assign vote_changed = next_i != prev_next_q;
  assign moved = changed || committed_changed || vote_changed || irq_status_i != prev_status_q ||
      prdata_i != prev_prdata_q || (irq_i != prev_irq_q && cluster_run_i == prev_run_q);

  assign ready_ok = !pready_i || (cluster_run_i && active_i && access);
  assign wait_ok = pready_i == (live && access && wait_q == 2'(WaitStates));
  assign error_data_ok = !pslverr_i || (pready_i && prdata_i == '0);
  assign cmd_pulse_ok = !cmd_write_i || (active_i && !restart_i);
  assign written_ok = prev_reset_q || !changed || prev_write_q || prev_restart_q;
  assign cleared_ok = prev_reset_q || !cleared || prev_write_q || prev_restart_q || prev_stopped_q;
  assign commit_ok = prev_reset_q || !committed_changed || prev_last_slot_q || prev_restart_q;
  assign hold_ok = prev_reset_q || prev_active_q || !moved;
  assign vote_ok = prev_reset_q || !vote_changed || prev_deliver_q || prev_last_slot_q ||
      prev_restart_q;
  assign link_kept_ok = prev_reset_q || !prev_restart_q || prev_last_slot_q ||
      link_i == prev_link_q;

  // ASSERTIONS
`ifdef FORMAL
  always @(posedge clk_i) begin
    a_reset_quiet : assert (rst_ni || !pready_i);
    if (rst_ni) begin
      a_ready : assert (ready_ok);
      a_wait : assert (wait_ok);
      a_error_data : assert (error_data_ok);
      a_cmd_pulse : assert (cmd_pulse_ok);
      a_written : assert (written_ok);
      a_cleared : assert (cleared_ok);
      a_commit : assert (commit_ok);
      a_hold : assert (hold_ok);
      a_vote : assert (vote_ok);
      a_link_kept : assert (link_kept_ok);
    end
  end
`else
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_i)
  else $error("PREADY high in reset");

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_i |-> ready_ok)
  else $error("PREADY outside an active access cycle of a running cluster");

  a_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live && access |-> wait_ok)
  else $error("PREADY after %0d wait states", wait_q);

  a_wait_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(live && access) |-> !pready_i)
  else $error("PREADY outside the access phase");

  a_error_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_i |-> error_data_ok)
  else $error("PSLVERR without PREADY or with read data %h", prdata_i);

  a_cmd_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_write_i |-> cmd_pulse_ok)
  else $error("command write on the restart cycle or in a slack cycle");

  a_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) changed |-> written_ok)
  else $error("register changed without a successful write");

  a_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cleared |-> cleared_ok)
  else $error("interrupt status cleared without a write");

  a_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_changed |-> commit_ok)
  else $error("committed configuration changed away from a frame edge");

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) moved |-> hold_ok)
  else $error("register moved in a slack cycle");

  a_vote :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vote_changed |-> vote_ok)
  else $error("settings vote changed away from a delivery or an edge");

  a_link_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prev_restart_q |-> link_kept_ok)
  else $error("LINK_COMP changed at a restart");
`endif

endmodule

bind ldr_regs ldr_regs_chk #(
    .FrameCycles(FrameCycles),
    .ConfigW    ($bits(shadow_q)),
    .LinkW      ($bits(link_shadow_q)),
    .IrqStatusW (IrqStatusW)
) u_regs_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active_i     (tbase.active),
    .slot_i       (tbase.slot),
    .cluster_run_i(fstat.cluster_run),
    .restart_i    (fstat.restart),
    .psel_i       (apb.psel),
    .penable_i    (apb.penable),
    .pwrite_i     (apb.pwrite),
    .pready_i     (apb.pready),
    .pslverr_i    (apb.pslverr),
    .prdata_i     (apb.prdata),
    .shadow_i     (shadow_q),
    .committed_i  (committed_q),
    .link_i       ({link_shadow_q, link_committed_q}),
    .agree_valid_i(agree.valid),
    .next_i       (next_q),
    .agreed_i     (agreed_q),
    .cmd_i        (cmd_q),
    .cmd_write_i  (regcfg.cmd_write),
    .irq_status_i (irq_status_q),
    .irq_enable_i (irq_enable_q),
    .irq_i        (irq_o)
);
