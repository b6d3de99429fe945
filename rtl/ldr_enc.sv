// Encoder of one 64-bit word into the four 32-bit shares of the (4,2) code.
module ldr_enc
  import ldr_pkg::*;
  import ldr_gf_pkg::*;
(
    input  logic [      DataW-1:0]             data_i,
    input  logic [      ChanW-1:0]             channel_id_i,
    output logic [     ShareW-1:0]             share_o,
    output logic [NumChannels-1:0][ShareW-1:0] shares_o
);

  // CODEWORDS
  for (genvar j = 0; j < NumCodewords; j++) begin : g_codeword
    sym_t m0;
    sym_t m1;

    assign m0 = data_i[2*j*SymW+:SymW];
    assign m1 = data_i[(2*j+1)*SymW+:SymW];

    for (genvar k = 0; k < NumChannels; k++) begin : g_symbol
      localparam gf_matrix_t M0 = gf_matrix(generator(k, 0));
      localparam gf_matrix_t M1 = gf_matrix(generator(k, 1));

      assign shares_o[k][j*SymW+:SymW] = gf_apply(m0, M0) ^ gf_apply(m1, M1);
    end
  end

  // LOCAL SHARE
  assign share_o = shares_o[channel_id_i];

endmodule
