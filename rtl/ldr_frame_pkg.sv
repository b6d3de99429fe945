// States and constants of the frame clock.
package ldr_frame_pkg;
  import ldr_pkg::*;

  // SENDER STATE CODES
  typedef enum logic [3:0] {
    StateListen   = 4'd0,
    StateAnnounce = 4'd1,
    StateCoarse   = 4'd2,
    StateLocked   = 4'd3,
    StateStarted  = 4'd4
  } frame_state_e;

  typedef enum logic [1:0] {
    ModeListen   = 2'd0,
    ModeAnnounce = 2'd1,
    ModeCoarse   = 2'd2,
    ModeLocked   = 2'd3
  } frame_mode_e;

  // PHASE DETECTOR
  localparam int unsigned MeasW = 6;
  localparam int unsigned MeasWindow = 8;  // accepted cycles, either side of the local edge
  localparam int unsigned DecidePos = 96;  // after the latest accepted arrival of any compensation

  // INITIAL SYNCHRONIZATION
  localparam int unsigned CoarseEvalPos = BeaconPeriod / 2;
  localparam int unsigned CoarseExitBand = 2;
  localparam int unsigned CoarseMaxRounds = 16;
  localparam int unsigned CoarseSettleRounds = 3;  // settled rounds in a row before locking
  localparam int unsigned CatchCodeMin = 13;  // half cycles, two codes this far start a catch-up
  localparam int unsigned CatchStep = 4;  // cycles moved by a catch-up, besides the slack
  localparam int unsigned CatchApplyPos = 160;  // past the decision, outside any other step
  localparam int unsigned JoinAgree = 3;  // cycles between two remote edges that agree
  localparam int unsigned LonelyFrames = 4;  // locked frames without two supporters

  function automatic logic state_has_frame(input logic [3:0] state);
    return (state == StateCoarse) || (state == StateLocked) || (state == StateStarted);
  endfunction

  function automatic logic state_running(input logic [3:0] state);
    return (state == StateLocked) || (state == StateStarted);
  endfunction

  function automatic logic state_announced(input logic [3:0] state);
    return (state != StateListen) && (state <= StateStarted);
  endfunction

endpackage
