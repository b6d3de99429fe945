// Three-stage error-and-erasure decoder of the four codewords of a word.
module ldr_dec
  import ldr_pkg::*;
  import ldr_gf_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
          ldr_time_if.dst    tbase,
          ldr_dec_if.decoder dec,
          ldr_res_if.decoder res
);

  typedef enum logic [1:0] {
    ModeRandom  = 2'd0,  // no erasure, one error corrected
    ModeErasure = 2'd1,  // one erasure, one check left
    ModePair    = 2'd2,  // two erasures, no check left
    ModeFail    = 2'd3   // three or four erasures
  } dec_mode_e;

  localparam int unsigned CountW = $clog2(NumChannels + 1);

  typedef sym_t [NumMsgSyms-1:0] msg_t;

  // ERASURE COUNT
  logic      [CountW-1:0] erase_count;
  dec_mode_e              mode;

  always_comb begin
    erase_count = '0;
    for (int k = 0; k < NumChannels; k++) begin
      erase_count += CountW'(dec.erase[k]);
    end
  end

  always_comb begin
    unique case (erase_count)
      CountW'(0): mode = ModeRandom;
      CountW'(1): mode = ModeErasure;
      CountW'(2): mode = ModePair;
      default:    mode = ModeFail;
    endcase
  end

  // STAGE 1: SYNDROMES
  sym_t [NumCodewords-1:0] synd1;
  sym_t [NumCodewords-1:0] synd2;
  msg_t [NumCodewords-1:0] message;

  for (genvar j = 0; j < NumCodewords; j++) begin : g_syndrome
    sym_t [NumChannels-1:0] received;
    sym_t [NumChannels-1:0] term1;
    sym_t [NumChannels-1:0] term2;

    // Erased symbols enter as zero, so the syndrome is that of the live symbols.
    for (genvar k = 0; k < NumChannels; k++) begin : g_symbol
      localparam gf_matrix_t Locator = gf_matrix(locator(k));
      localparam gf_matrix_t LocatorSq = gf_matrix(gf_mul(locator(k), locator(k)));

      assign received[k] = dec.erase[k] ? '0 : dec.share[k][j*SymW+:SymW];
      assign term1[k] = gf_apply(received[k], Locator);
      assign term2[k] = gf_apply(received[k], LocatorSq);
    end

    assign synd1[j]   = term1[0] ^ term1[1] ^ term1[2] ^ term1[3];
    assign synd2[j]   = term2[0] ^ term2[1] ^ term2[2] ^ term2[3];
    assign message[j] = received[NumMsgSyms-1:0];
  end

  // STAGE 1 REGISTERS
  logic                          valid_q1;
  slot_kind_e                    kind_q1;
  logic       [       SlotW-1:0] tx_slot_q1;
  logic       [ NumChannels-1:0] erase_q1;
  dec_mode_e                     mode_q1;
  sym_t       [NumCodewords-1:0] synd1_q1;
  sym_t       [NumCodewords-1:0] synd2_q1;
  msg_t       [NumCodewords-1:0] message_q1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else if (tbase.active) begin
      valid_q1 <= dec.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbase.active) begin
      kind_q1    <= dec.kind;
      tx_slot_q1 <= dec.tx_slot;
      erase_q1   <= dec.erase;
      mode_q1    <= mode;
      synd1_q1   <= synd1;
      synd2_q1   <= synd2;
      message_q1 <= message;
    end
  end

  // STAGE 2: LOCATION AND REBUILD
  cw_status_e [NumCodewords-1:0]            status;
  logic       [NumCodewords-1:0][ChanW-1:0] bad_chan;
  msg_t       [NumCodewords-1:0]            fixed;

  for (genvar j = 0; j < NumCodewords; j++) begin : g_locate
    logic [NumChannels-1:0] match;
    logic                   clean;
    msg_t                   magnitude;
    msg_t                   rebuilt;
    msg_t                   correction;

    // Position k explains the syndrome alone when S2 = S1 * X_k.
    for (genvar k = 0; k < NumChannels; k++) begin : g_match
      localparam gf_matrix_t Locator = gf_matrix(locator(k));

      assign match[k] = gf_apply(synd1_q1[j], Locator) == synd2_q1[j];
    end

    assign clean = (synd1_q1[j] == '0) && (synd2_q1[j] == '0);

    // Only the message positions need a correction value.
    for (genvar k = 0; k < NumMsgSyms; k++) begin : g_value
      localparam gf_matrix_t LocatorInv = gf_matrix(gf_inv(locator(k)));

      sym_t [NumChannels-1:0] pair_value;

      assign magnitude[k] = gf_apply(synd1_q1[j], LocatorInv);

      for (genvar o = 0; o < NumChannels; o++) begin : g_pair
        if (o == k) begin : g_self
          assign pair_value[o] = '0;
        end else begin : g_other
          localparam gf_matrix_t PairS1 = gf_matrix(pair_s1(k, o));
          localparam gf_matrix_t PairS2 = gf_matrix(pair_s2(k, o));

          assign pair_value[o] = erase_q1[o] ? gf_apply(
              synd1_q1[j], PairS1
          ) ^ gf_apply(
              synd2_q1[j], PairS2
          ) : '0;
        end
      end

      assign rebuilt[k] = pair_value[0] | pair_value[1] | pair_value[2] | pair_value[3];
    end

    always_comb begin
      status[j]   = CwUncorr;
      bad_chan[j] = '0;
      correction  = '0;
      unique case (mode_q1)
        ModeRandom: begin
          if (clean) begin
            status[j] = CwClean;
          end else if (|match) begin
            status[j]   = CwCorrected;
            bad_chan[j] = {match[3] | match[2], match[3] | match[1]};
            for (int k = 0; k < NumMsgSyms; k++) begin
              correction[k] = match[k] ? magnitude[k] : '0;
            end
          end
        end
        ModeErasure: begin
          if (|(match & erase_q1)) begin
            status[j] = CwErased;
            for (int k = 0; k < NumMsgSyms; k++) begin
              correction[k] = erase_q1[k] ? magnitude[k] : '0;
            end
          end
        end
        ModePair: begin
          status[j] = CwErased;
          for (int k = 0; k < NumMsgSyms; k++) begin
            correction[k] = erase_q1[k] ? rebuilt[k] : '0;
          end
        end
        default: begin
          status[j] = CwUncorr;
        end
      endcase
    end

    assign fixed[j] = message_q1[j] ^ correction;
  end

  // STAGE 2 REGISTERS
  logic                                     valid_q2;
  slot_kind_e                               kind_q2;
  logic       [       SlotW-1:0]            tx_slot_q2;
  logic       [ NumChannels-1:0]            erase_q2;
  cw_status_e [NumCodewords-1:0]            status_q2;
  logic       [NumCodewords-1:0][ChanW-1:0] bad_chan_q2;
  logic       [NumCodewords-1:0][SyndW-1:0] syndrome_q2;
  msg_t       [NumCodewords-1:0]            fixed_q2;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
    end else if (tbase.active) begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbase.active) begin
      kind_q2     <= kind_q1;
      tx_slot_q2  <= tx_slot_q1;
      erase_q2    <= erase_q1;
      status_q2   <= status;
      bad_chan_q2 <= bad_chan;
      fixed_q2    <= fixed;
      for (int j = 0; j < NumCodewords; j++) begin
        syndrome_q2[j] <= {synd2_q1[j], synd1_q1[j]};
      end
    end
  end

  // STAGE 3: RESULT
  logic uncorrectable;

  always_comb begin
    uncorrectable = 1'b0;
    for (int j = 0; j < NumCodewords; j++) begin
      uncorrectable |= status_q2[j] == CwUncorr;
    end
  end

  assign res.valid    = valid_q2;
  assign res.kind     = kind_q2;
  assign res.tx_slot  = tx_slot_q2;
  assign res.erase    = erase_q2;
  assign res.status   = status_q2;
  assign res.bad_chan = bad_chan_q2;
  assign res.syndrome = syndrome_q2;
  assign res.data     = uncorrectable ? '0 : DataW'(fixed_q2);

endmodule
