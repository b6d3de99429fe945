// Slot kinds ahead of the transmit slot, from the schedule.
interface ldr_sched_if;
  import ldr_pkg::*;

  slot_kind_e       req_kind;  // kind of transmit slot slot+ReqToTx, whose share read is requested now
  logic [SlotW-1:0] req_slot;
  slot_kind_e       ar_kind;  // kind of transmit slot slot+ArToTx, for AR gating

  modport src(output req_kind, output req_slot, output ar_kind);
  modport dst(input req_kind, input req_slot, input ar_kind);
endinterface
