// Local tier-2 share of the current transmit slot, from the landing buffer.
interface ldr_t2land_if;
  import ldr_pkg::*;

  logic              valid;  // the slot carries a tier-2 beat
  logic              void_share;  // the share missed its landing, send a void flit
  logic [ShareW-1:0] data;

  modport t2(output valid, output void_share, output data);
  modport xsched(input valid, input void_share, input data);
endinterface
