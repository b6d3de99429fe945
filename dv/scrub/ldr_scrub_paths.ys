# Fails if an input of the scrubber reaches an output without passing a flop. rst_ni is
# the one exception, because it holds rd_valid and wr_valid low in reset.
prep -flatten -top ldr_scrub_wrap
memory_map
opt -fast
select -set unit_in i:* i:clk_i i:rst_ni %u %d
select -set out_cone o:* %ci*:-$dff,$dffe,$sdff,$sdffe,$sdffce,$adff,$adffe,$aldff,$dlatch
select -list @out_cone i:* %i
select -assert-none @out_cone @unit_in %i
select -assert-any @out_cone i:rst_ni %i
