// Control flit arrivals of one link, in the core domain, for the frame clock.
interface ldr_marker_if;
  import ldr_pkg::*;

  logic                 arrive;  // one cycle, fixed delay after the flit left the receive aligner
  logic                 early;  // with arrive, the toggle was sampled half a cycle earlier
  ctrl_kind_e           kind;  // CtrlMarker or CtrlBeacon, held from arrive to the next arrive
  logic [FrameNumW-1:0] frame;
  logic [3:0]           state;
  logic [SubframeW-1:0] subframe;
  logic                 aligned;  // receive side in sync

  modport link(output arrive, output early, output kind, output frame, output state, output subframe, output aligned);
  modport frame_clk(input arrive, input early, input kind, input frame, input state, input subframe, input aligned);
endinterface
