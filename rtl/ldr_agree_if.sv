// Agreed command-phase records, delivered at one slot of every frame.
interface ldr_agree_if;
  import ldr_pkg::*;

  logic                             valid;  // active cycle of slot CmdDeliverySlot
  record_t [NumChannels-1:0]        rec;  // by source channel, held until the next valid
  logic    [NumLinks-1:0]           lost;  // one active cycle per command-phase copy lost on a link

  modport scx(output valid, output rec, output lost);
  modport dst(input valid, input rec, input lost);
endinterface
