// Command-phase words between the schedule and the source-congruent exchange.
interface ldr_cmd_if;
  import ldr_pkg::*;

  // transmit, for the current command-phase transmit slot
  logic [NumLinks-1:0][PayloadW-1:0] tx_word;

  // receive, at release of a command-phase slot
  logic                              rx_valid;
  slot_kind_e                        rx_kind;
  logic [SlotW-1:0]                  rx_slot;
  logic [NumLinks-1:0][PayloadW-1:0] rx_word;
  logic [NumLinks-1:0]               rx_ok;

  modport xsched(input tx_word, output rx_valid, output rx_kind, output rx_slot, output rx_word, output rx_ok);
  modport scx(output tx_word, input rx_valid, input rx_kind, input rx_slot, input rx_word, input rx_ok);
endinterface
