// Frame time base broadcast by the frame clock.
interface ldr_time_if;
  import ldr_pkg::*;

  logic                   active;  // cluster clock enable, high on slots only
  logic [SlotW-1:0]       slot;
  logic [FrameNumW-1:0]   frame;
  logic                   frame_edge;  // active cycle of slot 0
  logic                   running;  // schedule in force, markers sent
  logic                   started;  // clusters released from reset
  ctrl_kind_e             tx_ctrl;  // control flit to launch this cycle, CtrlNone for data
  logic [3:0]             tx_state;
  logic [SubframeW-1:0]   tx_subframe;

  modport src(
      output active,
      output slot,
      output frame,
      output frame_edge,
      output running,
      output started,
      output tx_ctrl,
      output tx_state,
      output tx_subframe
  );

  modport dst(
      input active,
      input slot,
      input frame,
      input frame_edge,
      input running,
      input started,
      input tx_ctrl,
      input tx_state,
      input tx_subframe
  );
endinterface
