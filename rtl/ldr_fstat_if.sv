// Agreed fault state and events, from the fault policy to the registers and front ends.
interface ldr_fstat_if;
  import ldr_pkg::*;

  // state, changed only at frame edges
  logic [NumChannels-1:0] exclude;
  logic                   adopted;
  logic                   cluster_run;  // cluster out of reset
  logic                   rebuild_active;
  logic [ChanW-1:0]       rebuild_target;
  logic [7:0]             rebuild_progress;
  logic                   rebuild_failed;  // last pass ended with an uncorrectable word
  logic                   rebuild_wb_lost;  // last pass failed on a lost write-back
  logic                   cmd_busy;  // local command word not yet executed or expired
  logic [7:0]             cmd_seq;  // seq of the last command executed or expired
  logic                   cmd_failed;  // that command expired without a majority
  logic [1:0]             start_state;  // 0 waiting, 1 started at power-up, 2 late join held

  // events, one active cycle at slot 0
  logic                   restart;  // flush front ends, reset configuration, clear status
  logic                   ev_exclude;
  logic                   ev_include;
  logic                   ev_rebuild_done;
  logic                   ev_cmd_done;

  modport fault(
      output exclude,
      output adopted,
      output cluster_run,
      output rebuild_active,
      output rebuild_target,
      output rebuild_progress,
      output rebuild_failed,
      output rebuild_wb_lost,
      output cmd_busy,
      output cmd_seq,
      output cmd_failed,
      output start_state,
      output restart,
      output ev_exclude,
      output ev_include,
      output ev_rebuild_done,
      output ev_cmd_done
  );

  modport dst(
      input exclude,
      input adopted,
      input cluster_run,
      input rebuild_active,
      input rebuild_target,
      input rebuild_progress,
      input rebuild_failed,
      input rebuild_wb_lost,
      input cmd_busy,
      input cmd_seq,
      input cmd_failed,
      input start_state,
      input restart,
      input ev_exclude,
      input ev_include,
      input ev_rebuild_done,
      input ev_cmd_done
  );
endinterface
