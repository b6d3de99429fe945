// Agreed tier-2 state and settings, from the fault policy to the tier-2 units.
interface ldr_t2ctl_if;
  import ldr_pkg::*;
  import ldr_t2_pkg::*;

  logic                           open;  // tier 2 accepts requests
  logic         [NumChannels-1:0] holders;  // channels whose tier-2 shares are decoded
  logic                           pass_tier2;  // the running rebuild pass is on tier 2
  t2_settings_t                   settings;  // agreed, in force in the next frame

  modport fault(output open, output holders, output pass_tier2, output settings);
  modport dst(input open, input holders, input pass_tier2, input settings);
endinterface
