// Tier-2 fill state and error events of this channel, for the health word and report.
interface ldr_t2stat_if;
  import ldr_pkg::*;

  logic       filled;  // zero fill done since the core reset
  logic [7:0] fill_progress;  // fill pointer, top 8 bits
  logic       late_share;  // void flit sent for a share that missed its landing
  logic       late_data;  // DRAM data after its deadline, dropped
  logic       stray;  // manager response with no outstanding request, dropped
  logic       late_b;  // B after the leave time
  logic       read_error;  // manager read error response
  logic       write_error;  // manager write error response
  logic       push_refused;  // processor push refused by the full buffer
  logic [1:0] wb_lost;  // tier-2 scrub and rebuild write-backs lost in this cycle

  modport t2(
      output filled,
      output fill_progress,
      output late_share,
      output late_data,
      output stray,
      output late_b,
      output read_error,
      output write_error,
      output push_refused,
      output wb_lost
  );

  modport fault(
      input filled,
      input fill_progress,
      input late_share,
      input late_data,
      input stray,
      input late_b,
      input read_error,
      input write_error,
      input push_refused,
      input wb_lost
  );
endinterface
