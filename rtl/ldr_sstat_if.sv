// Agreed stream and interrupt state of the exchange, for the registers.
interface ldr_sstat_if;
  import ldr_pkg::*;

  logic [NumChannels-1:0][ErrCountW-1:0] drop_count;  // agreed stream words dropped, by source
  logic [IrqW-1:0]                    irq_agreed;  // as on irq_agreed_o
  logic                               deliver;  // active cycle of the delivery slot

  modport scx(output drop_count, output irq_agreed, output deliver);
  modport dst(input drop_count, input irq_agreed, input deliver);
endinterface
