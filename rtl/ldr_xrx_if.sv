// Release read of one link's elastic buffer, in the core domain.
interface ldr_xrx_if;
  import ldr_pkg::*;

  logic                 rd_en;  // active cycle, entry below is being released
  logic [SlotW-1:0]     rd_slot;  // sender's transmit slot
  logic [FrameNumW-1:0] rd_frame;  // sender's frame number for that slot
  logic [PayloadW-1:0]  rd_data;  // valid from the next active cycle on
  logic                 rd_ok;  // written, tag matched, CRC passed

  modport xsched(output rd_en, output rd_slot, output rd_frame, input rd_data, input rd_ok);
  modport link(input rd_en, input rd_slot, input rd_frame, output rd_data, output rd_ok);
endinterface
