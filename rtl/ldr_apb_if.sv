// APB4 signals between the top and the register file.
interface ldr_apb_if;
  import ldr_pkg::*;

  logic [ApbAddrW-1:0] paddr;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbDataW-1:0] pwdata;
  logic [3:0]          pstrb;
  logic [2:0]          pprot;
  logic [ApbDataW-1:0] prdata;
  logic                pready;
  logic                pslverr;

  modport target(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );

  modport initiator(
      output paddr,
      output psel,
      output penable,
      output pwrite,
      output pwdata,
      output pstrb,
      output pprot,
      input prdata,
      input pready,
      input pslverr
  );
endinterface
