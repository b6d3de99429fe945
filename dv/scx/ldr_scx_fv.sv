// Proof harness of the exchange vote: four channels at 4-bit payloads, one of them arbitrary.
module ldr_scx_fv
  import ldr_pkg::*;
#(
    parameter int unsigned WordW = 4,
    parameter int unsigned NumWords = RecordWords
) (
    input logic clk_i,

    input logic [ChanW-1:0] faulty_i,
    input logic [NumChannels-1:0][NumWords-1:0][WordW-1:0] own_i,  // by channel
    input logic [NumChannels-1:0][NumWords-1:0][WordW-1:0] bad1_i,  // round 1, by receiver
    input logic [NumChannels-1:0][1:0][NumWords-1:0][WordW-1:0] bad2_i  // round 2
);

  typedef logic [NumWords-1:0][WordW-1:0] words_t;

  words_t [NumChannels-1:0][   NumLinks-1:0]      direct;
  words_t [NumChannels-1:0][   NumLinks-1:0][1:0] relayed;
  words_t [NumChannels-1:0][   NumLinks-1:0][1:0] relay;
  words_t [NumChannels-1:0][NumChannels-1:0]      agreed;

  // FOUR CHANNELS
  // Link l of channel c reaches channel j = (c + 1 + l) mod 4, which sees c on link
  // (c - j - 1) mod 4. The faulty channel sends free words to each receiver in each round.
  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    for (genvar l = 0; l < NumLinks; l++) begin : g_link
      localparam int unsigned Sender = (c + 1 + l) % NumChannels;
      localparam int unsigned BackLink = (c + 2 * NumChannels - Sender - 1) % NumChannels;

      assign direct[c][l] = (faulty_i == ChanW'(Sender)) ? bad1_i[c] : own_i[Sender];
      assign relayed[c][l][0] = (faulty_i == ChanW'(Sender)) ? bad2_i[c][0] :
          relay[Sender][BackLink][0];
      assign relayed[c][l][1] = (faulty_i == ChanW'(Sender)) ? bad2_i[c][1] :
          relay[Sender][BackLink][1];
    end

    ldr_scx_vote #(
        .WordW   (WordW),
        .NumWords(NumWords)
    ) u_vote (
        .channel_id_i(ChanW'(c)),
        .own_i       (own_i[c]),
        .direct_i    (direct[c]),
        .relayed_i   (relayed[c]),
        .relay_o     (relay[c]),
        .agreed_o    (agreed[c])
    );
  end

  // PROPERTIES
  logic agreement_ok;
  logic validity_ok;

  always_comb begin
    agreement_ok = 1'b1;
    validity_ok  = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      for (int d = 0; d < NumChannels; d++) begin
        if (faulty_i != ChanW'(c) && faulty_i != ChanW'(d)) begin
          if (agreed[c] != agreed[d]) agreement_ok = 1'b0;
          if (agreed[c][d] != own_i[d]) validity_ok = 1'b0;
        end
      end
    end
  end

  a_agreement :
  assert property (@(posedge clk_i) agreement_ok);
  a_validity :
  assert property (@(posedge clk_i) validity_ok);

endmodule
