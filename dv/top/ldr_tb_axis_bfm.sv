// Stream driver and monitor, interrupt monitor and cluster cycle count of one channel.
`timescale 1ps / 1fs
module ldr_tb_axis_bfm
  import ldr_pkg::*;
  import ldr_tb_pkg::*;
#(
    parameter int unsigned Chan = 0,
    parameter int unsigned FrameCycles = 512
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cluster_ce_i,
    input logic cluster_rst_i,
    input logic [FlitW-1:0] tx_flit_i,

    output logic [DataW-1:0] s_tdata_o,
    output logic [StrbW-1:0] s_tkeep_o,
    output logic s_tlast_o,
    output logic s_tvalid_o,
    input logic s_tready_i,

    input logic [DataW-1:0] m_tdata_i,
    input logic [StrbW-1:0] m_tkeep_i,
    input logic m_tlast_i,
    input logic [ChanW-1:0] m_tid_i,
    input logic m_tvalid_i,
    output logic m_tready_o,

    input logic [IrqW-1:0] irq_req_drive_i,
    output logic [IrqW-1:0] irq_req_o,
    input logic [IrqW-1:0] irq_agreed_i,
    input logic irq_i,

    output longint cc_o,
    output bit run_o
);

  localparam int SlotsPerFrame = FrameCycles - 1;

  ldr_tb_cluster_clock count;
  longint cc;
  bit run;
  int rst_low_cycles;
  int cluster_rst_cycles;

  bit probe = 1'b0;  // offer a word with the cluster in reset and count acceptances
  int probe_accepts = 0;

  bit m_waiting;
  axis_rec_t m_held;
  logic [IrqW-1:0] irq_agreed_q;
  logic irq_q;
  logic [IrqW-1:0] irq_req_q;

  assign cc_o = cc;
  assign run_o = run;

  always @(posedge clk_i) begin
    bit ended;
    rst_low_cycles = rst_ni ? 0 : rst_low_cycles + 1;
    if (rst_low_cycles > 1 && (s_tready_i || m_tvalid_i || irq_i || irq_agreed_i != '0)) begin
      fail($sformatf("ch%0d stream or interrupt output active in core reset", Chan));
    end

    // outputs are registered, so the first cycle of a cluster reset may still show them
    cluster_rst_cycles = cluster_rst_i === 1'b1 ? cluster_rst_cycles + 1 : 0;
    if (cluster_rst_cycles > 1 && (s_tready_i || m_tvalid_i || irq_i || irq_agreed_i != '0)) begin
      fail($sformatf("ch%0d a stream or interrupt output is high while the cluster is in reset", Chan));
    end

    ended = count.step(rst_ni, cluster_ce_i, cluster_rst_i, tx_flit_i);
    cc = count.cc;
    if (ended) begin
      if (count.ran && count.marker) frame_log[Chan].push_back('{cc: cc - 1, frame: count.frame});
      if (count.ran) sample_cycle();
      run = count.ran;
      drive_cycle();
    end
    if (!count.ran) begin
      run = 1'b0;
      if (probe && s_tvalid_o && s_tready_i === 1'b1) probe_accepts++;
      s_tvalid_o <= probe;
      m_waiting = 1'b0;
    end
  end

  task automatic sample_cycle();
    // s_axis
    s_ready_log[Chan].push_back('{cc: cc, ready: s_tready_i});
    if (s_tvalid_o && s_tready_i) begin
      s_in_log[Chan].push_back('{cc: cc, data: s_tdata_o, keep: s_tkeep_o, last: s_tlast_o, tid: '0});
      if (s_axis_queue[Chan].size() != 0) void'(s_axis_queue[Chan].pop_front());
    end

    // m_axis
    if (m_tvalid_i) begin
      axis_rec_t now;
      now = '{cc: cc, data: m_tdata_i, keep: m_tkeep_i, last: m_tlast_i, tid: m_tid_i};
      if (m_waiting && (now.data !== m_held.data || now.keep !== m_held.keep || now.last !== m_held.last ||
                        now.tid !== m_held.tid)) begin
        fail($sformatf("ch%0d m_axis payload changed while TVALID waited", Chan));
      end
      if (m_tready_o) begin
        m_log[Chan].push_back(now);
        m_waiting = 1'b0;
      end else begin
        m_waiting = 1'b1;
        m_held = now;
        hit("m_axis backpressure");
      end
    end else if (m_waiting) begin
      fail($sformatf("ch%0d m_axis TVALID dropped without a handshake", Chan));
      m_waiting = 1'b0;
    end

    // interrupts
    if (irq_log[Chan].size() == 0 || irq_agreed_i !== irq_agreed_q || irq_i !== irq_q) begin
      irq_log[Chan].push_back('{cc: cc, value: irq_agreed_i, irq: irq_i});
    end
    irq_agreed_q = irq_agreed_i;
    irq_q = irq_i;
    if (irq_req_log[Chan].size() == 0 || irq_req_o !== irq_req_q) begin
      irq_req_log[Chan].push_back('{cc: cc, value: irq_req_o, irq: 1'b0});
    end
    irq_req_q = irq_req_o;
  endtask

  task automatic drive_cycle();
    if (!s_tvalid_o || s_tready_i || !run) begin
      if (run && s_axis_queue[Chan].size() != 0 && s_axis_draw(Chan) >= s_axis_gap_pct) begin
        s_tvalid_o <= 1'b1;
        s_tdata_o <= s_axis_queue[Chan][0].data;
        s_tkeep_o <= s_axis_queue[Chan][0].keep;
        s_tlast_o <= s_axis_queue[Chan][0].last;
      end else begin
        s_tvalid_o <= 1'b0;
      end
    end
    m_tready_o <= cycle_hash(cc + 1, m_axis_salt) >= m_axis_stall_pct;
    irq_req_o <= irq_req_drive_i;
  endtask

  initial begin
    count = new(Chan, SlotsPerFrame);
    cc = 0;
    run = 1'b0;
    rst_low_cycles = 0;
    cluster_rst_cycles = 0;
    m_waiting = 1'b0;
    irq_agreed_q = '0;
    irq_q = 1'b0;
    irq_req_q = '0;
    s_tvalid_o = 1'b0;
    s_tdata_o = '0;
    s_tkeep_o = '0;
    s_tlast_o = 1'b0;
    m_tready_o = 1'b0;
    irq_req_o = '0;
  end

endmodule
