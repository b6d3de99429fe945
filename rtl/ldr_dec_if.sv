// Four released shares of one slot, into the decoder.
interface ldr_dec_if;
  import ldr_pkg::*;

  logic                                valid;  // the slot carried a read in this channel
  slot_kind_e                          kind;
  logic [SlotW-1:0]                    tx_slot;
  logic [NumChannels-1:0][ShareW-1:0]  share;  // indexed by channel number
  logic [NumChannels-1:0]              erase;

  modport xsched(output valid, output kind, output tx_slot, output share, output erase);
  modport decoder(input valid, input kind, input tx_slot, input share, input erase);
endinterface
