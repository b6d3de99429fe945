// One source's pushes into the tier-2 pending-write buffer.
interface ldr_t2push_if;
  import ldr_pkg::*;
  import ldr_t2_pkg::*;

  logic                       valid;
  logic                       ready;  // low when the buffer refuses, the same in every channel
  t2_word_addr_t              addr;
  logic          [ShareW-1:0] share;
  logic                       writeback;  // scrub or rebuild write-back, dropped if stale
  logic          [T2StampW-1:0] stamp;  // lookup stamp of the read behind a write-back
  logic                         rebuild;  // write-back of a rebuild word, else of a scrub block
  logic                         skip;  // scrub block word not written back, sent with strobes low

  modport src(
      output valid,
      input ready,
      output addr,
      output share,
      output writeback,
      output stamp,
      output rebuild,
      output skip
  );

  modport t2(
      input valid,
      output ready,
      input addr,
      input share,
      input writeback,
      input stamp,
      input rebuild,
      input skip
  );
endinterface
