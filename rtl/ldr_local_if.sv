// Local fields of this channel's record, sampled by the exchange at slot 0.
interface ldr_local_if;
  import ldr_pkg::*;

  health_t             health;
  logic [PayloadW-1:0] report;  // slice tbase.frame mod ReportSlices
  cmd_word_t           command;

  modport fault(output health, output report, output command);
  modport scx(input health, input report, input command);
endinterface
