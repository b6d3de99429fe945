# Fails if any AXI input reaches ARREADY, AWREADY or WREADY without passing a flop.
prep -flatten -top ldr_axi_wrap
memory_map
opt -fast
select -set flops t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$adffe t:$aldff t:$dlatch
select -set axi_in i:awid_i i:awaddr_i i:awlen_i i:awsize_i i:awburst_i i:awvalid_i i:wdata_i i:wstrb_i i:wlast_i i:wvalid_i i:bready_i i:arid_i i:araddr_i i:arlen_i i:arsize_i i:arburst_i i:arvalid_i i:rready_i
select -set ready_cone o:arready_o o:awready_o %u o:wready_o %u %ci*:-$dff,$dffe,$sdff,$sdffe,$sdffce,$adff,$adffe,$aldff,$dlatch
select -list @ready_cone i:* %i
select -assert-none @ready_cone @axi_in %i
select -assert-any @ready_cone i:rst_ni %i
