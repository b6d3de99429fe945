// Lockstep AXI4 initiator for one channel, replaying the shared stream by cluster cycle.
`timescale 1ps / 1fs
module ldr_tb_axi_bfm
  import ldr_pkg::*;
  import ldr_tb_pkg::*;
#(
    parameter int unsigned Chan = 0,
    parameter int unsigned Group = 0,
    parameter int unsigned FrameCycles = 512
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cluster_ce_i,
    input logic cluster_rst_i,
    input logic [FlitW-1:0] tx_flit_i,

    output logic [TbIdW-1:0] awid_o,
    output logic [AxiAddrW-1:0] awaddr_o,
    output logic [7:0] awlen_o,
    output logic [2:0] awsize_o,
    output logic [1:0] awburst_o,
    output logic awvalid_o,
    input logic awready_i,
    output logic [DataW-1:0] wdata_o,
    output logic [StrbW-1:0] wstrb_o,
    output logic wlast_o,
    output logic wvalid_o,
    input logic wready_i,
    input logic [TbIdW-1:0] bid_i,
    input logic [1:0] bresp_i,
    input logic bvalid_i,
    output logic bready_o,
    output logic [TbIdW-1:0] arid_o,
    output logic [AxiAddrW-1:0] araddr_o,
    output logic [7:0] arlen_o,
    output logic [2:0] arsize_o,
    output logic [1:0] arburst_o,
    output logic arvalid_o,
    input logic arready_i,
    input logic [TbIdW-1:0] rid_i,
    input logic [DataW-1:0] rdata_i,
    input logic [1:0] rresp_i,
    input logic rlast_i,
    input logic rvalid_i,
    output logic rready_o
);

  localparam int SlotsPerFrame = FrameCycles - 1;
  localparam int TxToRvalid = ReadLatencySlots - ArToTx;
  localparam int MarkerFlitDelay = 1;  // slot 0 marker is on the port during slot 1

  // outstanding read burst
  typedef struct {
    ldr_tb_ar_cmd cmd;
    longint ar_cc;
    int beat;
    longint expect_cc[$];
  } rd_entry_t;

  // STATE
  longint cc;  // number of the cluster cycle in progress
  bit released;
  bit held;  // idle after a release, until the cluster runs again
  int ar_index;
  int aw_index;
  int w_index;
  int w_beat;
  rd_entry_t rd_queue[$];
  ldr_tb_aw_cmd b_queue[$];
  ldr_tb_model model;

  bit r_pending;
  longint r_present_cc;
  logic [TbIdW+DataW+3-1:0] r_held;
  bit b_pending;
  logic [TbIdW+2-1:0] b_held;
  longint last_r_hs_cc;
  longint slot0_cc;
  longint last_marker_cc;
  bit slot_known;
  longint frame_r_beats;
  int rst_low_cycles;
  bit was_running;
  bit armed;
  bit marker_known;
  logic [FrameNumW-1:0] marker_frame;  // frame number of the last marker while running
  longint marker_slot0;
  int restarts;

  // PROBE
  // While set, AR and W are offered with the cluster in reset, and every acceptance is
  // counted.
  bit probe_ar = 1'b0;
  int probe_cycles = 0;
  int probe_accepts = 0;

  // per-frame R beat counts, for throughput
  longint frame_beats[$];
  longint r_beats_total;
  longint ar_total;
  longint b_total;

  function automatic int slot_of(input longint cycle);
    longint delta;
    delta = (cycle - slot0_cc) % SlotsPerFrame;
    if (delta < 0) delta += SlotsPerFrame;
    return int'(delta);
  endfunction

  function automatic bit is_ctrl(input logic [FlitW-1:0] flit);
    return flit == make_flit(flit[FlitW-1-:PayloadW], 1'b1);
  endfunction

  function automatic bit outstanding_done();
    return ar_index == ar_count(Chan, Group) && aw_index == aw_count(Chan, Group) &&
        w_index == aw_count(Chan, Group) && rd_queue.size() == 0 && b_queue.size() == 0;
  endfunction

  // Checks of a channel that is meant to misbehave are dropped.
  function automatic void bfm_fail(input string msg);
    if (!unchecked[Chan]) fail(Group == 0 ? msg : $sformatf("group %0d: %s", Group, msg));
  endfunction

  // Every group of one channel writes into one model of the word values.
  initial begin
    if (models[Chan] == null) models[Chan] = new(Chan);
    model = models[Chan];
  end

  // SEQUENCER
  always @(posedge clk_i) begin
    group_done[Chan][Group] = outstanding_done();
    if (probe_ar) begin
      probe_cycles++;
      if ((arvalid_o && arready_i) || (wvalid_o && wready_i)) probe_accepts++;
    end
    if (!rst_ni) begin
      rst_low_cycles++;
      // from the first cycle of a reset in operation, from the second at power-up
      if (!cluster_rst_i && (was_running || rst_low_cycles > 1)) begin
        bfm_fail($sformatf("ch%0d cluster_rst_o low in cycle %0d of a core reset", Chan, rst_low_cycles));
      end
      if (rst_low_cycles > 1 && (arready_i || awready_i || wready_i || rvalid_i || bvalid_i)) begin
        bfm_fail($sformatf("ch%0d AXI port ready or valid while the core is in reset", Chan));
      end
    end else begin
      rst_low_cycles = 0;
      if (released) was_running = 1'b1;
    end

    // The cluster counts as released only after cluster_rst_o has been seen high, so a
    // random power-up value is not taken for a release.
    if (cluster_rst_i === 1'b1 && rst_low_cycles > 1) armed = 1'b1;

    if (cluster_rst_i !== 1'b0 || !armed || !running[Chan]) begin
      if (released && !held) begin
        held = 1'b1;
        if (cluster_rst_i !== 1'b0) begin
          hit("cluster reset after release");
          $display("%t ch%0d cluster back in reset at cc %0d", $realtime, Chan, cc);
        end
      end
      if (held && rst_ni === 1'b1 && cluster_ce_i === 1'b1) follow_frames();
      drive_idle();
    end else if (cluster_ce_i) begin
      if (!released) begin
        released = 1'b1;
        $display("%t ch%0d cluster released", $realtime, Chan);
      end else if (held) begin
        resume();
      end
      sample_cycle();
      cc++;
      drive_cycle();
    end
  end

  task automatic drive_idle();
    arvalid_o <= probe_ar;
    araddr_o <= '0;
    arlen_o <= '0;
    arburst_o <= BurstIncr;
    arsize_o <= 3'd3;
    awvalid_o <= 1'b0;
    wvalid_o  <= probe_ar;
    wstrb_o <= '0;
    wlast_o <= 1'b1;
    rready_o  <= 1'b0;
    bready_o  <= 1'b0;
  endtask

  // HOLD AND RESUME
  // The cluster cycle count runs on through a hold and is set again from the frame number
  // of every marker, so a channel back from a core reset counts like the others. Frame
  // numbers are taken relative to the last marker seen while running, because a reset
  // channel numbers its frames from zero until it is adopted.
  task automatic follow_frames();
    if (marker_known && is_ctrl(tx_flit_i) && tx_flit_i[FlitW-1-:4] == CtrlMarker) begin
      slot0_cc = marker_slot0 + longint'(FrameNumW'(tx_flit_i[FlitW-5-:FrameNumW] - marker_frame)) * SlotsPerFrame;
      cc = slot0_cc + MarkerFlitDelay;
    end
    cc++;
  endtask

  // Requests accepted before the hold are never answered, a partly sent W burst is
  // abandoned, and requests due before the release are skipped.
  task automatic resume();
    int skipped;
    held = 1'b0;
    restarts++;
    rd_queue = {};
    b_queue = {};
    r_pending = 1'b0;
    b_pending = 1'b0;
    next_free_cc[Chan] = 0;
    resume_cc[Chan] = cc;
    last_r_hs_cc = -1000;
    if (w_beat != 0) w_index++;
    w_beat = 0;
    if (aw_index < w_index) aw_index = w_index;
    skipped = 0;
    while (ar_index < ar_count(Chan, Group) && ar_at(Chan, Group, ar_index).issue_cc < cc) begin
      ar_index++;
      skipped++;
    end
    while (aw_index < aw_count(Chan, Group) && aw_at(Chan, Group, aw_index).issue_cc < cc) begin
      aw_index++;
      skipped++;
    end
    w_index = aw_index;
    hit("AXI resumed after a hold");
    $display("%t ch%0d group %0d cluster running again at cc %0d, %0d requests skipped", $realtime, Chan, Group, cc,
             skipped);
  endtask

  // HANDSHAKES OF THE CLUSTER CYCLE THAT ENDED
  task automatic sample_cycle();
    // slot map from the marker on link 0
    if (is_ctrl(tx_flit_i) && tx_flit_i[FlitW-1-:4] == CtrlMarker) begin
      if (slot_known && cc - MarkerFlitDelay - slot0_cc != SlotsPerFrame) begin
        bfm_fail($sformatf("ch%0d frame of %0d cluster cycles, expected %0d", Chan,
                       cc - MarkerFlitDelay - slot0_cc, SlotsPerFrame));
      end
      if (slot_known) frame_beats.push_back(frame_r_beats);
      frame_r_beats = 0;
      slot0_cc = cc - MarkerFlitDelay;
      slot_known = 1'b1;
      marker_known = 1'b1;
      marker_frame = tx_flit_i[FlitW-5-:FrameNumW];
      marker_slot0 = slot0_cc;
    end

    // AR
    if (arvalid_o && arready_i) begin
      rd_entry_t entry;
      foreach (rd_queue[i]) begin
        if (rd_queue[i].cmd.illegal) begin
          bfm_fail($sformatf("ch%0d AR handshake at cc %0d while an error burst (%s) is still answering", Chan,
                         cc, rd_queue[i].cmd.tag));
        end
      end
      entry.cmd = ar_at(Chan, Group, ar_index);
      entry.ar_cc = cc;
      entry.beat = 0;
      plan_beats(entry);
      rd_queue.push_back(entry);
      log_handshake(HsAr);
      ar_index++;
      ar_total++;
    end

    // AW
    if (awvalid_o && awready_i) begin
      log_handshake(HsAw);
      b_queue.push_back(aw_at(Chan, Group, aw_index));
      aw_index++;
    end

    // W
    if (wvalid_o && wready_i) begin
      ldr_tb_aw_cmd cmd;
      cmd = aw_at(Chan, Group, w_index);
      log_handshake(HsW);
      model.write_beat(cmd, w_beat, cc);
      if (w_beat == int'(cmd.len)) begin
        w_index++;
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end

    // R
    if (rvalid_i) begin
      if (!r_pending) begin
        r_pending = 1'b1;
        r_present_cc = cc;
        r_held = {rid_i, rdata_i, rresp_i, rlast_i};
      end else if (r_held != {rid_i, rdata_i, rresp_i, rlast_i}) begin
        bfm_fail($sformatf("ch%0d R payload changed while RVALID waited", Chan));
      end
      if (rready_o) begin
        check_r_beat();
        r_pending = 1'b0;
        last_r_hs_cc = cc;
        frame_r_beats++;
        r_beats_total++;
      end else begin
        hit("R backpressure");
      end
    end else if (r_pending) begin
      bfm_fail($sformatf("ch%0d RVALID dropped without a handshake", Chan));
      r_pending = 1'b0;
    end

    // B
    if (bvalid_i) begin
      if (b_queue.size() == 0) begin
        bfm_fail($sformatf("ch%0d B response with no write outstanding", Chan));
      end else begin
        model.b_seen(b_queue[0], cc);
      end
      if (!b_pending) begin
        b_pending = 1'b1;
        b_held = {bid_i, bresp_i};
      end else if (b_held != {bid_i, bresp_i}) begin
        bfm_fail($sformatf("ch%0d B payload changed while BVALID waited", Chan));
      end
      if (bready_o) begin
        check_b();
        b_pending = 1'b0;
      end else begin
        hit("B backpressure");
      end
    end else if (b_pending) begin
      bfm_fail($sformatf("ch%0d BVALID dropped without a handshake", Chan));
      b_pending = 1'b0;
    end
  endtask

  function automatic void log_handshake(input hs_kind_e kind);
    if (Group == 0) hs_log[Chan].push_back('{cc: cc, kind: kind});
    else group_hs_log[Group][Chan].push_back('{cc: cc, kind: kind});
  endfunction

  // Beats take processor transmit slots in order from A + 5, and each appears on R 27
  // slots after its transmit slot. This plan is only checked in tests that ask for it.
  task automatic plan_beats(inout rd_entry_t entry);
    longint tx;
    entry.expect_cc = {};
    entry.expect_cc.push_back(entry.ar_cc + ReadLatencySlots);
    if (!strict_beats || !slot_known || entry.cmd.illegal) return;
    tx = entry.ar_cc + ArToTx;
    if (!is_proc_slot(slot_of(tx), FrameCycles)) begin
      bfm_fail($sformatf("ch%0d AR at cc %0d accepted for transmit slot %0d, which is no processor slot",
                     Chan, entry.ar_cc, slot_of(tx)));
    end
    if (tx < next_free_cc[Chan]) begin
      bfm_fail($sformatf("ch%0d AR at cc %0d accepted for a taken transmit slot", Chan, entry.ar_cc));
    end
    entry.expect_cc = {};
    for (int i = 0; i <= int'(entry.cmd.len); i++) begin
      while (!is_proc_slot(slot_of(tx), FrameCycles)) begin
        tx++;
      end
      entry.expect_cc.push_back(tx + TxToRvalid);
      tx++;
    end
    next_free_cc[Chan] = tx;
  endtask

  function automatic void note_group_latency(input int latency);
    if (unchecked[Chan]) return;
    note_latency(latency);
    group_latency_count[Group]++;
    if (latency < group_latency_min[Group]) group_latency_min[Group] = latency;
    if (latency > group_latency_max[Group]) group_latency_max[Group] = latency;
  endfunction

  task automatic check_r_beat();
    longint word;
    longint expected;
    string allowed;
    if (rd_queue.size() == 0) begin
      bfm_fail($sformatf("ch%0d R beat with no read outstanding", Chan));
      return;
    end
    if (Group == 0) r_log[Chan].push_back('{cc: cc, id: rid_i, data: rdata_i, resp: rresp_i, last: rlast_i});
    else group_r_log[Group][Chan].push_back('{cc: cc, id: rid_i, data: rdata_i, resp: rresp_i, last: rlast_i});
    beats_checked++;

    if (rid_i != rd_queue[0].cmd.id) begin
      bfm_fail($sformatf("ch%0d RID %0h, expected %0h", Chan, rid_i, rd_queue[0].cmd.id));
    end
    if (rlast_i != (rd_queue[0].beat == int'(rd_queue[0].cmd.len))) begin
      bfm_fail($sformatf("ch%0d RLAST %0b on beat %0d of %0d", Chan, rlast_i, rd_queue[0].beat,
                     rd_queue[0].cmd.len + 1));
    end

    // timing
    if (rd_queue[0].beat < rd_queue[0].expect_cc.size()) begin
      expected = rd_queue[0].expect_cc[rd_queue[0].beat];
      if (last_r_hs_cc + 1 > expected) begin
        expected = last_r_hs_cc + 1;
        if (rd_queue[0].beat == 0) hit("first beat behind R backpressure");
      end
      if (r_present_cc != expected) begin
        bfm_fail($sformatf("ch%0d %s beat %0d of read at cc %0d (%s) appeared at cc %0d, expected %0d",
                       Chan, rd_queue[0].beat == 0 ? "first" : "later", rd_queue[0].beat,
                       rd_queue[0].ar_cc, rd_queue[0].cmd.tag, r_present_cc, expected));
      end
      if (rd_queue[0].beat == 0 && last_r_hs_cc + 1 <= rd_queue[0].ar_cc + ReadLatencySlots) begin
        note_group_latency(int'(r_present_cc - rd_queue[0].ar_cc));
      end
    end

    // data
    if (rd_queue[0].cmd.illegal) begin
      if (rresp_i != RespSlverr || rdata_i != '0) begin
        bfm_fail($sformatf("ch%0d illegal read (%s) beat %0d gave resp %0d data %016h, expected SLVERR and zero",
                       Chan, rd_queue[0].cmd.tag, rd_queue[0].beat, rresp_i, rdata_i));
      end
      hit("illegal read beat");
    end else begin
      word = beat_addr(rd_queue[0].cmd.addr, rd_queue[0].cmd.size, rd_queue[0].beat) >> 3;
      if (rresp_i != RespOkay) begin
        bfm_fail($sformatf("ch%0d read (%s) of word %0h at cc %0d answered resp %0d", Chan,
                       rd_queue[0].cmd.tag, word, cc, rresp_i));
      end else if (!model.read_ok(word, rd_queue[0].ar_cc, r_present_cc, rdata_i, allowed)) begin
        bfm_fail($sformatf("ch%0d read (%s) of word %0h at cc %0d returned %016h, allowed%s", Chan,
                       rd_queue[0].cmd.tag, word, cc, rdata_i, allowed));
      end
    end

    if (rd_queue[0].beat == int'(rd_queue[0].cmd.len)) begin
      void'(rd_queue.pop_front());
    end else begin
      rd_queue[0].beat++;
    end
  endtask

  task automatic check_b();
    ldr_tb_aw_cmd cmd;
    if (Group == 0) b_log[Chan].push_back('{cc: cc, id: bid_i, resp: bresp_i});
    else group_b_log[Group][Chan].push_back('{cc: cc, id: bid_i, resp: bresp_i});
    b_checked++;
    if (b_queue.size() == 0) return;
    cmd = b_queue.pop_front();
    b_total++;
    if (w_index <= aw_index - 1 - b_queue.size()) begin
      bfm_fail($sformatf("ch%0d B response for %s before its last W beat", Chan, cmd.tag));
    end
    if (bid_i != cmd.id) bfm_fail($sformatf("ch%0d BID %0h, expected %0h", Chan, bid_i, cmd.id));
    if (bresp_i != (cmd.illegal ? RespSlverr : RespOkay)) begin
      bfm_fail($sformatf("ch%0d B response %0d for %s write, expected %0d", Chan, bresp_i, cmd.tag,
                     cmd.illegal ? RespSlverr : RespOkay));
    end
  endtask

  // OUTPUTS FOR THE NEXT CLUSTER CYCLE
  task automatic drive_cycle();
    if (!arvalid_o || arready_i) begin
      if (ar_index < ar_count(Chan, Group) && ar_at(Chan, Group, ar_index).issue_cc <= cc) begin
        ldr_tb_ar_cmd cmd;
        cmd = ar_at(Chan, Group, ar_index);
        arvalid_o <= 1'b1;
        arid_o <= cmd.id;
        araddr_o <= cmd.addr;
        arlen_o <= cmd.len;
        arsize_o <= cmd.size;
        arburst_o <= cmd.burst;
      end else begin
        arvalid_o <= 1'b0;
      end
    end

    if (!awvalid_o || awready_i) begin
      if (aw_index < aw_count(Chan, Group) && aw_at(Chan, Group, aw_index).issue_cc <= cc) begin
        ldr_tb_aw_cmd cmd;
        cmd = aw_at(Chan, Group, aw_index);
        awvalid_o <= 1'b1;
        awid_o <= cmd.id;
        awaddr_o <= cmd.addr;
        awlen_o <= cmd.len;
        awsize_o <= cmd.size;
        awburst_o <= cmd.burst;
      end else begin
        awvalid_o <= 1'b0;
      end
    end

    // W beats of a burst may start in the cycle its AW is first offered
    if (!wvalid_o || wready_i) begin
      if (w_index < aw_count(Chan, Group) && aw_at(Chan, Group, w_index).issue_cc <= cc &&
          cycle_hash(cc, ready_salt + 16 * Group + 1) >= wvalid_gap_pct) begin
        ldr_tb_aw_cmd cmd;
        cmd = aw_at(Chan, Group, w_index);
        wvalid_o <= 1'b1;
        wdata_o <= cmd.data[w_beat];
        wstrb_o <= cmd.strb[w_beat];
        wlast_o <= (w_beat == int'(cmd.len));
      end else begin
        wvalid_o <= 1'b0;
      end
    end

    rready_o <= cc >= rready_low_until[Group] && cycle_hash(cc, ready_salt + 16 * Group) >= rready_busy_pct;
    bready_o <= cycle_hash(cc, ready_salt + 16 * Group + 2) >= bready_busy_pct;
  endtask

  initial begin
    cc = 0;
    released = 1'b0;
    held = 1'b0;
    marker_known = 1'b0;
    marker_frame = '0;
    marker_slot0 = 0;
    restarts = 0;
    ar_index = 0;
    aw_index = 0;
    w_index = 0;
    w_beat = 0;
    r_pending = 1'b0;
    b_pending = 1'b0;
    last_r_hs_cc = -1000;
    slot_known = 1'b0;
    next_free_cc[Chan] = 0;
    frame_r_beats = 0;
    rst_low_cycles = 0;
    was_running = 1'b0;
    armed = 1'b0;
    r_beats_total = 0;
    ar_total = 0;
    b_total = 0;
    arvalid_o = 1'b0;
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    rready_o = 1'b0;
    bready_o = 1'b0;
    arid_o = '0;
    araddr_o = '0;
    arlen_o = '0;
    arsize_o = '0;
    arburst_o = '0;
    awid_o = '0;
    awaddr_o = '0;
    awlen_o = '0;
    awsize_o = '0;
    awburst_o = '0;
    wdata_o = '0;
    wstrb_o = '0;
    wlast_o = 1'b0;
  end

endmodule
