// Lockstep APB4 initiator for one channel, issuing queued accesses by cluster cycle.
`timescale 1ps / 1fs
module ldr_tb_apb_bfm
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

    output logic [ApbAddrW-1:0] paddr_o,
    output logic psel_o,
    output logic penable_o,
    output logic pwrite_o,
    output logic [ApbDataW-1:0] pwdata_o,
    output logic [3:0] pstrb_o,
    output logic [2:0] pprot_o,
    input logic [ApbDataW-1:0] prdata_i,
    input logic pready_i,
    input logic pslverr_i
);

  typedef enum int {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_phase_e;

  apb_phase_e phase;
  ldr_tb_cluster_clock count;
  longint cc;
  longint setup_cc;
  bit probe = 1'b0;  // offer a read with the cluster in reset and count completions
  int probe_accepts = 0;

  always @(posedge clk_i) begin
    bit ended;
    ended = count.step(rst_ni, cluster_ce_i, cluster_rst_i, tx_flit_i);
    cc = count.cc;
    if (count.rst_low_cycles > 1 && pready_i === 1'b1) fail($sformatf("ch%0d PREADY high in core reset", Chan));

    if (!count.ran) begin
      if (phase != ApbIdle) begin
        apb_done[Chan].push_back('{cc: cc, data: '0, slverr: 1'b1, dropped: 1'b1,
                                   tag: apb_queue[Chan][0].tag});
        void'(apb_queue[Chan].pop_front());
        if (!apb_drop_ok) fail($sformatf("ch%0d APB access cut short by a cluster reset", Chan));
      end
      phase = ApbIdle;
      if (probe && psel_o && penable_o && pready_i === 1'b1) probe_accepts++;
      psel_o <= probe;
      penable_o <= probe && psel_o;
      pwrite_o <= 1'b0;
    end else if (ended) begin
      case (phase)
        ApbSetup: begin
          phase = ApbAccess;
          penable_o <= 1'b1;
        end
        ApbAccess: begin
          if (pready_i) begin
            if (cc != setup_cc + 1 + ApbWaitStates) begin
              fail($sformatf("ch%0d APB access with setup in cc %0d completed in cc %0d", Chan, setup_cc, cc));
            end
            apb_done[Chan].push_back('{cc: cc, data: prdata_i, slverr: pslverr_i, dropped: 1'b0,
                                       tag: apb_queue[Chan][0].tag});
            void'(apb_queue[Chan].pop_front());
            phase = ApbIdle;
            psel_o <= 1'b0;
            penable_o <= 1'b0;
          end
        end
        default: ;
      endcase
      if (phase == ApbIdle && apb_queue[Chan].size() != 0 && apb_queue[Chan][0].issue_cc <= cc + 1) begin
        phase = ApbSetup;
        setup_cc = cc + 1;
        psel_o <= 1'b1;
        penable_o <= 1'b0;
        paddr_o <= apb_queue[Chan][0].addr;
        pwrite_o <= apb_queue[Chan][0].write;
        pwdata_o <= apb_queue[Chan][0].write ? apb_queue[Chan][0].data : '0;
        if (apb_attr.exists(apb_queue[Chan][0].tag)) begin
          pstrb_o <= apb_attr[apb_queue[Chan][0].tag].strb;
          pprot_o <= apb_attr[apb_queue[Chan][0].tag].prot;
        end else begin
          pstrb_o <= apb_queue[Chan][0].write ? 4'hf : 4'h0;
          pprot_o <= 3'b001;
        end
      end
    end
  end

  initial begin
    phase = ApbIdle;
    count = new(Chan, FrameCycles - 1);
    cc = 0;
    paddr_o = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

endmodule
