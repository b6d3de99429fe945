// Round-2 relay selection and bitwise majority vote of the source-congruent exchange.
module ldr_scx_vote
  import ldr_pkg::*;
#(
    parameter int unsigned WordW = PayloadW,
    parameter int unsigned NumWords = RecordWords
) (
    input logic [ChanW-1:0] channel_id_i,

    input logic [NumWords-1:0][WordW-1:0] own_i,
    input logic [NumLinks-1:0][NumWords-1:0][WordW-1:0] direct_i,  // by link
    input logic [NumLinks-1:0][1:0][NumWords-1:0][WordW-1:0] relayed_i,  // by link, position
    output logic [NumLinks-1:0][1:0][NumWords-1:0][WordW-1:0] relay_o,  // by link, position
    output logic [NumChannels-1:0][NumWords-1:0][WordW-1:0] agreed_o  // by channel
);

  typedef logic [NumWords-1:0][WordW-1:0] words_t;

  // CHANNEL ON EACH LINK
  logic [NumLinks-1:0][ChanW-1:0] link_chan;

  for (genvar l = 0; l < NumLinks; l++) begin : g_link_chan
    assign link_chan[l] = channel_id_i + ChanW'(l + 1);
  end

  // RELAY SELECTION
  // The two sources relayed towards link l are the other two links, lower channel first.
  for (genvar l = 0; l < NumLinks; l++) begin : g_relay
    localparam int unsigned LinkA = (l + 1) % NumLinks;
    localparam int unsigned LinkB = (l + 2) % NumLinks;
    logic a_first;

    assign a_first = link_chan[LinkA] < link_chan[LinkB];
    assign relay_o[l][0] = a_first ? direct_i[LinkA] : direct_i[LinkB];
    assign relay_o[l][1] = a_first ? direct_i[LinkB] : direct_i[LinkA];
  end

  // VOTE PER REMOTE SOURCE
  // Source on link s reaches us directly and through the channels on links a and b. Each of
  // those relays it in position 0 or 1 by its rank against the third remote channel.
  words_t [NumLinks-1:0] voted;

  for (genvar s = 0; s < NumLinks; s++) begin : g_vote
    localparam int unsigned LinkA = (s + 1) % NumLinks;
    localparam int unsigned LinkB = (s + 2) % NumLinks;
    logic   pos_a;
    logic   pos_b;
    words_t copy_direct;
    words_t copy_a;
    words_t copy_b;

    assign pos_a = link_chan[s] > link_chan[LinkB];
    assign pos_b = link_chan[s] > link_chan[LinkA];
    assign copy_direct = direct_i[s];
    assign copy_a = relayed_i[LinkA][pos_a];
    assign copy_b = relayed_i[LinkB][pos_b];
    assign voted[s] = (copy_direct & copy_a) | (copy_direct & copy_b) | (copy_a & copy_b);
  end

  // RECORDS BY CHANNEL
  for (genvar c = 0; c < NumChannels; c++) begin : g_agreed
    logic [ChanW-1:0] offset;

    assign offset = ChanW'(c) - channel_id_i;

    always_comb begin
      unique case (offset)
        2'd1: agreed_o[c] = voted[0];
        2'd2: agreed_o[c] = voted[1];
        2'd3: agreed_o[c] = voted[2];
        default: agreed_o[c] = own_i;
      endcase
    end
  end

endmodule
