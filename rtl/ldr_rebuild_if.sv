// Rebuild pass control between the fault policy and the scrubber.
interface ldr_rebuild_if;
  import ldr_pkg::*;

  logic             start;  // active cycle of slot 0, the pass starts in this frame
  logic [ChanW-1:0] target;  // valid with start
  logic             busy;  // from start until done
  logic             done;  // taken in one active cycle, every result of the pass is in
  logic             error;  // an uncorrectable word in the pass, cleared by start
  logic [      7:0] progress;  // pass pointer, top 8 bits
  logic             lost;  // a rebuild write-back of the pass was lost, cleared by start
  logic [      2:0] wb_lost;  // scrub and rebuild write-backs lost in the cycle before

  modport fault(
      output start,
      output target,
      input busy,
      input done,
      input error,
      input progress,
      input lost,
      input wb_lost
  );
  modport scrub(
      input start,
      input target,
      output busy,
      output done,
      output error,
      output progress,
      output lost,
      output wb_lost
  );
endinterface
