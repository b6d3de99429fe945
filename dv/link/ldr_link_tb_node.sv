// One channel of the link testbench: time base, slot traffic, release and the link.
module ldr_link_tb_node
  import ldr_pkg::*;
  import ldr_link_tb_pkg::*;
#(
    parameter int unsigned Node = 0,
    parameter int unsigned Peer = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             rx_clk_i,
    input  logic             rx_rst_ni,
    input  logic             rx_valid_i,
    input  logic [FlitW-1:0] rx_data_i,
    output logic [FlitW-1:0] tx_data_o
);

  timeunit 1ps / 1fs;

  ldr_time_if tbase ();
  ldr_xtx_if tx ();
  ldr_xrx_if rx ();
  ldr_marker_if marker ();
  ldr_linkstat_if stat ();

  ldr_link #(
      .FrameCycles(FrameCycles)
  ) u_link (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rx_clk_i  (rx_clk_i),
      .rx_rst_ni (rx_rst_ni),
      .tbase     (tbase),
      .tx        (tx),
      .rx        (rx),
      .marker    (marker),
      .stat      (stat),
      .tx_data_o (tx_data_o),
      .rx_valid_i(rx_valid_i),
      .rx_data_i (rx_data_i)
  );

  // TIME BASE
  // The frame counter keeps running through a core reset of the link, as if the frame
  // clock rejoined at once. Node 1 picks its slack to hold the skew target.
  int unsigned     slot = 0;
  int unsigned     frame = 0;
  int unsigned     slack_left = 0;
  bit              in_slack = 1'b0;
  int unsigned     start_slot = 0;
  bit              started = 1'b0;
  bit              beacon_mode = 1'b0;  // not locked: beacons every BeaconPeriod cycles
  bit              listen_mode = 1'b0;  // no frame: idle flits only
  longint unsigned cycle = 0;
  longint unsigned last_edge_cycle = 0;
  int unsigned     counter = 0;
  int unsigned     slack_once = 0;  // slack of the next frame end when nonzero

  function automatic int unsigned choose_slack();
    realtime own_edge[3];
    realtime peer_edge;
    real best;
    int unsigned choice;
    longint unsigned peer_key;

    if (Node == 0) return 1;
    peer_key = slot_key(Peer, frame + 1, 0);
    if (edge_time.exists(peer_key)) begin
      peer_edge = edge_time[peer_key];
    end else if (edge_time.exists(slot_key(Peer, frame, 0))) begin
      peer_edge = edge_time[slot_key(Peer, frame, 0)] + FrameCycles * NominalPeriod;
    end else begin
      return 1;
    end
    best   = 1.0e9;
    choice = 1;
    for (int s = 0; s < 3; s++) begin
      real skew;
      own_edge[s] = $realtime + s * NominalPeriod;
      skew = (own_edge[s] - peer_edge) / NominalPeriod - skew_target;
      if (skew < 0) skew = -skew;
      if (skew < best - 0.01) begin
        best   = skew;
        choice = s;
      end
    end
    return choice;
  endfunction

  task automatic drive_slot();
    int unsigned release_slot;
    int unsigned release_frame;

    tbase.active      <= !in_slack;
    tbase.slot        <= SlotW'(slot);
    tbase.frame       <= FrameNumW'(frame);
    tbase.frame_edge  <= !in_slack && slot == 0;
    tbase.running     <= 1'b1;
    tbase.started     <= 1'b1;
    tbase.tx_state    <= 4'(Node + 1);
    tbase.tx_subframe <= SubframeW'(slot / BeaconPeriod);
    if (in_slack) begin
      tbase.tx_ctrl <= CtrlSlack;
    end else if (listen_mode) begin
      tbase.tx_ctrl <= CtrlIdle;
    end else if (beacon_mode && slot % BeaconPeriod == 0) begin
      tbase.tx_ctrl <= CtrlBeacon;
    end else if (slot == 0) begin
      tbase.tx_ctrl <= CtrlMarker;
    end else begin
      tbase.tx_ctrl <= CtrlNone;
    end
    unique case (payload_mode)
      PayloadZero: tx.payload <= '0;
      PayloadOnes: tx.payload <= '1;
      PayloadConstant: tx.payload <= 32'h3C5A_A5C3;
      PayloadCounter: begin
        tx.payload <= PayloadW'(counter);
        if (!in_slack && !listen_mode && slot != 0) counter++;
      end
      default: tx.payload <= {frame[7:0], slot[11:0], 12'($urandom)};
    endcase

    if (slot >= release_delay[Node]) begin
      release_slot  = slot - release_delay[Node];
      release_frame = frame;
    end else begin
      release_slot  = slot + FrameSlots - release_delay[Node];
      release_frame = frame - 1;
    end
    rx.rd_en    <= !in_slack && started;
    rx.rd_slot  <= SlotW'(release_slot);
    rx.rd_frame <= FrameNumW'(release_frame);
  endtask

  initial begin
    tbase.active = 1'b0;
    tbase.slot = '0;
    tbase.frame = '0;
    tbase.frame_edge = 1'b0;
    tbase.running = 1'b0;
    tbase.started = 1'b0;
    tbase.tx_ctrl = CtrlIdle;
    tbase.tx_state = '0;
    tbase.tx_subframe = '0;
    tx.payload = '0;
    rx.rd_en = 1'b0;
    rx.rd_slot = '0;
    rx.rd_frame = '0;
  end

  // RELEASE CHECK, SENT LOG AND FRAME ADVANCE
  // Data of a release in active cycle X is checked in the next active cycle.
  bit          pending = 1'b0;
  int unsigned pending_frame;
  int unsigned pending_slot;
  int unsigned arrive_count = 0;
  int          arrive_latency        [$];
  int          arrive_half_latency   [$];  // half cycles, less the early bit
  real         arrive_skew           [$];  // own frame edge after the sender's, cycles
  int unsigned arrive_bad_fields = 0;
  int unsigned arrive_false = 0;

  always @(posedge clk_i) begin
    cycle++;
    if (tbase.active) begin
      if (pending) begin
        longint unsigned key;
        key = slot_key(Peer, pending_frame, pending_slot);
        releases[Node]++;
        if (rx.rd_ok) begin
          if (!sent.exists(key)) begin
            $fatal(1, "node %0d released frame %0d slot %0d that was never sent", Node,
                   pending_frame, pending_slot);
          end
          if (rx.rd_data !== sent[key]) begin
            $fatal(1, "node %0d frame %0d slot %0d: data %h, expected %h", Node, pending_frame,
                   pending_slot, rx.rd_data, sent[key]);
          end
          if (crc_fail.exists(key)) begin
            $fatal(1, "node %0d frame %0d slot %0d released although its flit failed CRC", Node,
                   pending_frame, pending_slot);
          end
          if (control_slot.exists(key)) begin
            $fatal(1, "node %0d frame %0d slot %0d: control flit released as data", Node,
                   pending_frame, pending_slot);
          end
          released_ok[Node]++;
        end else if (control_slot.exists(key)) begin
          released_control[Node]++;
        end else begin
          released_bad[Node]++;
          if (crc_fail.exists(key)) begin
            crc_fail_seen[Node]++;
          end else if (strict[Node]) begin
            $fatal(1, "node %0d frame %0d slot %0d missing in a clean window", Node, pending_frame,
                   pending_slot);
          end
        end
      end
      pending = rx.rd_en;
      pending_frame = 32'(rx.rd_frame);
      pending_slot = 32'(rx.rd_slot);
    end

    if (stat.crc_error) crc_pulses[Node]++;
    if (stat.missing) begin
      missing_pulses[Node]++;
      if (strict[Node]) strict_missing[Node]++;
    end
    // Arrivals are checked in clean windows. While a link relocks, a counter-like payload
    // can hold a false lock for a few flits, which is counted and reported.
    if (marker.arrive && rst_ni) begin
      bit fields_ok;
      arrive_count++;
      fields_ok = (marker.kind == CtrlMarker || marker.kind == CtrlBeacon) &&
          marker.state == 4'(Peer + 1);
      if (marker.subframe == 0 && cycle - last_edge_cycle < 64'(FrameCycles / 2)) begin
        if (marker.frame == FrameNumW'(frame)) begin
          arrive_latency.push_back(int'(cycle - 1 - last_edge_cycle));
          arrive_half_latency.push_back(2 * int'(cycle - 1 - last_edge_cycle) - int'(marker.early));
          if (edge_time.exists(slot_key(Peer, frame, 0))) begin
            arrive_skew.push_back((edge_time[slot_key(Node, frame, 0)] -
                                   edge_time[slot_key(Peer, frame, 0)]) / NominalPeriod);
          end else begin
            $fatal(1, "node %0d: no frame edge of node %0d for frame %0d", Node, Peer, frame);
          end
        end else begin
          fields_ok = 1'b0;
        end
      end
      if (!fields_ok) begin
        if (strict[Node]) begin
          $display("%t node %0d arrival: kind %0d frame %0d subframe %0d state %0d", $realtime,
                   Node, marker.kind, marker.frame, marker.subframe, marker.state);
          arrive_bad_fields++;
        end else begin
          arrive_false++;
        end
      end
    end

    if (started) begin
      // record what the link loads at this edge
      if (rst_ni) begin
        if (tbase.tx_ctrl == CtrlMarker || tbase.tx_ctrl == CtrlBeacon) begin
          control_slot[slot_key(Node, 32'(tbase.frame), 32'(tbase.slot))] = 1'b1;
        end else if (tbase.tx_ctrl == CtrlNone) begin
          sent[slot_key(Node, 32'(tbase.frame), 32'(tbase.slot))] = tx.payload;
        end
      end

      if (in_slack) begin
        slack_left--;
        if (slack_left == 0) begin
          in_slack = 1'b0;
          slot = 0;
          frame++;
        end
      end else if (slot == FrameSlots - 1) begin
        slack_left = choose_slack();
        if (slack_once != 0) begin
          slack_left = slack_once;
          slack_once = 0;
        end
        if (slack_left == 0) begin
          slot = 0;
          frame++;
        end else begin
          in_slack = 1'b1;
        end
      end else begin
        slot++;
      end
    end else begin
      started = 1'b1;
      slot = start_slot;
    end

    if (!in_slack && slot == 0) begin
      edge_time[slot_key(Node, frame, 0)] = $realtime;
      last_edge_cycle = cycle;
    end
    drive_slot();
  end

endmodule
