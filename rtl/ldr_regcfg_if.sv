// Register configuration committed at frame edges, agreed policy settings, and command writes.
interface ldr_regcfg_if;
  import ldr_pkg::*;

  logic [NumLinks-1:0][LinkCompW-1:0]    link_comp;  // own setting, kept across a restart
  settings_t                             own_settings;  // committed, sent in the record

  // agreed settings, in force from the second edge after the write
  logic                                  scrub_en;
  logic [1:0]                            scrub_period;  // scrub in frames where frame mod 2**p is 0
  logic [3:0]                            rebuild_rate;  // next frame's rate, set at the delivery
  logic [ErrCountW-1:0]                  accuse_threshold;  // errors per window that accuse
  logic [ErrCountW-1:0]                  accuse_threshold_next;  // voted for the next frame
  logic [3:0]                            accuse_window;  // window of 2**w frames
  logic [7:0]                            cmd_watchdog;  // frames
  logic [7:0]                            start_watchdog;  // frames
  logic                                  narrow_band;  // locked dead band of the frame clock
  logic [NumChannels-1:0][IrqW-1:0]      irq_enable;  // per source and request

  // command register write, one active cycle, not committed at an edge
  logic                                  cmd_write;
  cmd_word_t                             cmd_word;

  modport regs(
      output link_comp,
      output own_settings,
      output scrub_en,
      output scrub_period,
      output rebuild_rate,
      output accuse_threshold,
      output accuse_threshold_next,
      output accuse_window,
      output cmd_watchdog,
      output start_watchdog,
      output narrow_band,
      output irq_enable,
      output cmd_write,
      output cmd_word
  );

  modport dst(
      input link_comp,
      input own_settings,
      input scrub_en,
      input scrub_period,
      input rebuild_rate,
      input accuse_threshold,
      input accuse_threshold_next,
      input accuse_window,
      input cmd_watchdog,
      input start_watchdog,
      input narrow_band,
      input irq_enable,
      input cmd_write,
      input cmd_word
  );
endinterface
