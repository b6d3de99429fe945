// Local share read data, presented in its transmit slot.
interface ldr_shrd_if;
  import ldr_pkg::*;

  logic              valid;  // a read was requested for this slot
  logic [ShareW-1:0] data;

  modport share(output valid, output data);
  modport xsched(input valid, input data);
endinterface
