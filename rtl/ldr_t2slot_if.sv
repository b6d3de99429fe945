// Tier-2 reads granted by the slot map and the tier-2 beats of each transmit slot.
interface ldr_t2slot_if;
  import ldr_pkg::*;
  import ldr_t2_pkg::*;

  // grants, from the slot map
  logic                        accept;  // a tier-2 read took the far slot in this slot
  t2_read_kind_e               kind;  // processor burst or RMW read
  logic          [ GroupW-1:0] group;
  t2_word_addr_t               addr;  // first word
  logic          [T2BeatW-1:0] last_beat;  // beats minus one, zero for an RMW read

  // room, from the landing buffer
  logic                        proc_room;  // an entry is free in the next slot, after this slot's accept

  // launch, from the slot map
  logic                        tx_beat;  // transmit slot slot+ReqToTx carries a processor tier-2 beat
  logic          [ GroupW-1:0] tx_group;

  modport arb(
      output accept,
      output kind,
      output group,
      output addr,
      output last_beat,
      input proc_room,
      output tx_beat,
      output tx_group
  );

  modport t2(
      input accept,
      input kind,
      input group,
      input addr,
      input last_beat,
      output proc_room,
      input tx_beat,
      input tx_group
  );
endinterface
