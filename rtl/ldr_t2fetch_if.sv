// Tier-2 scrub and rebuild reads, prefetched ahead of their slots.
interface ldr_t2fetch_if;
  import ldr_pkg::*;
  import ldr_t2_pkg::*;

  logic                       valid;  // first slot of the block is T2FetchSlots ahead
  t2_read_kind_e              kind;  // scrub block or rebuild word
  t2_word_addr_t              addr;  // first word
  logic          [T2StampW-1:0] stamp;  // lookup slot of the read, returned with each write-back

  modport scrub(output valid, output kind, output addr, input stamp);
  modport t2(input valid, input kind, input addr, output stamp);
endinterface
