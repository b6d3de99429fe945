// Data flit payload for one link's transmit slot.
interface ldr_xtx_if;
  import ldr_pkg::*;

  logic [PayloadW-1:0] payload;

  modport xsched(output payload);
  modport link(input payload);
endinterface
