// One requester's reads and writes into the share array.
interface ldr_shreq_if;
  import ldr_pkg::*;

  // read, request stage, only in a slot of the requester's kind
  logic                 rd_valid;
  logic [WordAddrW-1:0] rd_addr;
  logic [StampW-1:0]    rd_stamp;  // share stamp at the request, kept for a write-back
  logic [GroupW-1:0]    rd_group;  // processing group of a processor read, zero otherwise

  // write into the write queue
  logic                 wr_valid;
  logic                 wr_ready;
  logic [WordAddrW-1:0] wr_addr;
  logic [ShareW-1:0]    wr_share;
  logic                 wr_writeback;  // scrub or rebuild write-back, dropped if stale
  logic [StampW-1:0]    wr_stamp;  // rd_stamp of the read behind a write-back

  modport requester(
      output rd_valid,
      output rd_addr,
      input rd_stamp,
      output rd_group,
      output wr_valid,
      input wr_ready,
      output wr_addr,
      output wr_share,
      output wr_writeback,
      output wr_stamp
  );

  modport share(
      input rd_valid,
      input rd_addr,
      output rd_stamp,
      input wr_valid,
      output wr_ready,
      input wr_addr,
      input wr_share,
      input wr_writeback,
      input wr_stamp
  );

  modport mon(input rd_valid, input rd_addr, input rd_group);
endinterface
