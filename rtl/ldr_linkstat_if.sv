// Link health in the core domain, for fault capture.
interface ldr_linkstat_if;
  import ldr_pkg::*;

  logic       aligned;
  logic       crc_error;  // one cycle per failed flit
  logic       missing;  // one cycle per released entry that was absent or stale

  modport link(output aligned, output crc_error, output missing);
  modport dst(input aligned, input crc_error, input missing);
endinterface
