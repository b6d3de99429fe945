// One processing group's claim on processor slots and its write-hazard view.
interface ldr_slot_if;
  import ldr_pkg::*;
  import ldr_axi_pkg::*;

  // read side, from the group
  logic                       ar_wait;  // ARVALID held, not taken, room for a burst
  logic                       ar_fire;
  logic                       open;  // a burst of this group is issuing
  logic                       open_next;
  logic                       last_next;  // the open burst's next beat is its last
  logic                       rmw_next;  // an RMW read waits next cycle
  word_addr_t                 rmw_addr;  // word of the oldest waiting RMW read
  word_addr_t                 rmw_addr_next;  // word of the RMW read behind the oldest one

  // write table, from the group
  word_addr_t [WordSlots-1:0] word_addr;
  logic       [WordSlots-1:0] word_flight;  // RMW read issued, merged word not yet queued

  // from the arbiter
  logic       [WordSlots-1:0] push_blocked;  // another group's RMW on this word is in flight
  logic                       rmw_hold;  // the oldest RMW read meets another group's write

  modport group(
      output ar_wait,
      output ar_fire,
      output open,
      output open_next,
      output last_next,
      output rmw_next,
      output rmw_addr,
      output rmw_addr_next,
      output word_addr,
      output word_flight,
      input push_blocked,
      input rmw_hold
  );

  modport arb(
      input ar_wait,
      input ar_fire,
      input open,
      input open_next,
      input last_next,
      input rmw_next,
      input rmw_addr,
      input rmw_addr_next,
      input word_addr,
      input word_flight,
      output push_blocked,
      output rmw_hold
  );

  modport mon(
      input ar_wait,
      input ar_fire,
      input open,
      input open_next,
      input last_next,
      input rmw_next,
      input rmw_addr,
      input rmw_addr_next,
      input word_addr,
      input word_flight,
      input push_blocked,
      input rmw_hold
  );
endinterface
