// Write-queue probe into channel 0's share array, included in the body of ldr_tb_top.
// This is the only place that knows the path to the queue counts and the processor port.

// LAST SLOT OF A FRAME
int probe_frame_ends = 0;
bit probe_end_refused = 1'b0;  // processor write refused
int probe_end_level[4] = '{default: 0};

// RESTART SLOT
int probe_restarts = 0;
bit probe_edge_refused = 1'b0;  // processor write refused in the slot before
bit probe_edge_withdrawn = 1'b0;  // and not presented in the restart slot
int probe_edge_level[4] = '{default: 0};

// PREVIOUS ACTIVE SLOT
bit probe_last_refused = 1'b0;
int probe_last_level[4] = '{default: 0};

// Sampled at the clock edge that ends each slot, so every value is the one of that slot.
always @(posedge g_chan[0].u_dut.clk_i) begin
  int level[4];
  bit refused;
  if (g_chan[0].u_dut.rst_ni === 1'b1 && g_chan[0].u_dut.tbase.active === 1'b1) begin
    for (int b = 0; b < 4; b++) level[b] = int'(g_chan[0].u_dut.u_share.u_wq.count_q[b]);
    refused = g_chan[0].u_dut.u_share.wr_valid[0] === 1'b1 && g_chan[0].u_dut.u_share.wr_ready !== 1'b1;

    if (g_chan[0].u_dut.fstat.restart === 1'b1) begin
      probe_restarts++;
      probe_edge_refused = probe_last_refused;
      probe_edge_withdrawn = probe_last_refused && g_chan[0].u_dut.u_share.wr_valid[0] !== 1'b1;
      probe_edge_level = probe_last_level;
    end

    if (int'(g_chan[0].u_dut.tbase.slot) == int'(FrameCycles) - 2) begin
      probe_frame_ends++;
      probe_end_refused = refused;
      probe_end_level = level;
    end

    probe_last_refused = refused;
    probe_last_level = level;
  end
end
