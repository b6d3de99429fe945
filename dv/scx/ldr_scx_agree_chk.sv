// Agreement and validity of the records delivered by four exchange instances.
module ldr_scx_agree_chk
  import ldr_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic    [NumChannels-1:0]                  faulty_i,       // at most one bit set
    input logic    [NumChannels-1:0]                  agree_valid_i,
    input record_t [NumChannels-1:0][NumChannels-1:0] agree_rec_i     // by channel, source
);

  logic any_valid;
  logic deliver_ok;
  logic agreement_ok;
  logic validity_ok;

  assign any_valid = |(agree_valid_i & ~faulty_i);

  always_comb begin
    deliver_ok   = 1'b1;
    agreement_ok = 1'b1;
    validity_ok  = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      for (int d = 0; d < NumChannels; d++) begin
        if (!faulty_i[c] && !faulty_i[d]) begin
          if (agree_valid_i[c] != agree_valid_i[d]) deliver_ok = 1'b0;
          if (agree_rec_i[c] != agree_rec_i[d]) agreement_ok = 1'b0;
          if (agree_rec_i[c][d] != agree_rec_i[d][d]) validity_ok = 1'b0;
        end
      end
    end
  end

  a_one_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(faulty_i))
  else $error("more than one faulty channel");

  a_deliver_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_valid |-> deliver_ok)
  else $error("fault-free channels deliver in different cycles");

  a_agreement :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_valid |-> agreement_ok)
  else $error("fault-free channels deliver different records");

  a_validity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_valid |-> validity_ok)
  else $error("record of a fault-free source not delivered as sent");

endmodule
