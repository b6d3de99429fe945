# Fails if any AXI input of any group reaches an ARREADY, AWREADY or WREADY without a flop.
hierarchy -top ldr_top
proc
flatten
memory_map
opt -fast
select -set axi_in i:s_axi_*_i
select -set ready_cone o:s_axi_arready_o o:s_axi_awready_o %u o:s_axi_wready_o %u %ci*:-$dff,$dffe,$sdff,$sdffe,$sdffce,$adff,$adffe,$aldff,$dlatch
select -assert-none @ready_cone @axi_in %i
select -assert-any @ready_cone i:rst_ni %i
