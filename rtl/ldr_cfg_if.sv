// Configuration committed at frame edges.
interface ldr_cfg_if;
  import ldr_pkg::*;

  logic [NumChannels-1:0]               exclude;  // erased in every decode
  logic [NumLinks-1:0][LinkCompW-1:0]   link_comp;  // link-delay compensation, half cycles
  logic                                 scrub_en;
  logic [3:0]                           rebuild_rate;  // schedule setting, 0 is no rebuild slots
  logic                                 narrow_band;  // agreed, locked dead band

  modport src(
      output exclude,
      output link_comp,
      output scrub_en,
      output rebuild_rate,
      output narrow_band
  );
  modport dst(
      input exclude,
      input link_comp,
      input scrub_en,
      input rebuild_rate,
      input narrow_band
  );
endinterface
