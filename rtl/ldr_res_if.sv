// Decoded word of one slot, with its per-codeword status.
interface ldr_res_if;
  import ldr_pkg::*;

  logic                                valid;
  slot_kind_e                          kind;
  logic [SlotW-1:0]                    tx_slot;
  logic [DataW-1:0]                    data;  // zero when any codeword is uncorrectable
  cw_status_e [NumCodewords-1:0]       status;
  logic [NumCodewords-1:0][ChanW-1:0]  bad_chan;  // channel corrected, when status is CwCorrected
  logic [NumCodewords-1:0][SyndW-1:0]  syndrome;
  logic [NumChannels-1:0]              erase;

  modport decoder(
      output valid,
      output kind,
      output tx_slot,
      output data,
      output status,
      output bad_chan,
      output syndrome,
      output erase
  );

  modport dst(
      input valid,
      input kind,
      input tx_slot,
      input data,
      input status,
      input bad_chan,
      input syndrome,
      input erase
  );
endinterface
