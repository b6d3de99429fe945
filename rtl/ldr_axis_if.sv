// AXI4-Stream signals between the top and the exchange.
interface ldr_axis_if;
  import ldr_pkg::*;

  logic [DataW-1:0] tdata;
  logic [StrbW-1:0] tkeep;
  logic             tlast;
  logic [ChanW-1:0] tid;
  logic             tvalid;
  logic             tready;

  modport src(output tdata, output tkeep, output tlast, output tid, output tvalid, input tready);
  modport dst(input tdata, input tkeep, input tlast, input tid, input tvalid, output tready);
endinterface
