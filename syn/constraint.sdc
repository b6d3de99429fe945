# Block constraints of ldr_top and of the unit layout tops in syn/. Units are picoseconds.
set clk_period 2083
set rx_period 2083
set design $::env(DESIGN_NAME)

# CLOCKS
create_clock -name core_clk -period $clk_period [get_ports clk_i]

if {$design eq "ldr_top"} {
  set rx_count 3
  for {set l 0} {$l < 3} {incr l} {
    create_clock -name rx_clk$l -period $rx_period [get_ports "rx_clk_i\[$l\]"]
  }
} elseif {$design eq "ldr_link_lint"} {
  set rx_count 1
  create_clock -name rx_clk0 -period $rx_period [get_ports rx_clk_i]
} else {
  set rx_count 0
}

# PORT BUDGETS
# Every data port gets 40% of the period outside the block and a hold requirement of
# 5%, so that no port path is left without a minimum delay. The receive ports of a link
# are set again below against their own clock, which replaces the core budget.
set port_max [expr {0.4 * $clk_period}]
set port_min [expr {0.05 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock core_clk $data_inputs
set_input_delay -min $port_min -clock core_clk $data_inputs
set_output_delay -max $port_max -clock core_clk [all_outputs]
set_output_delay -min [expr {-$port_min}] -clock core_clk [all_outputs]

# The top packs the three receive words into one vector of 40-bit flits.
set flit_width 40
for {set l 0} {$l < $rx_count} {incr l} {
  if {$design eq "ldr_top"} {
    set rx_inputs [get_ports "rx_rst_ni\[$l\] rx_valid_i\[$l\]"]
    for {set b [expr {$l * $flit_width}]} {$b < ($l + 1) * $flit_width} {incr b} {
      lappend rx_inputs [get_ports "rx_data_i\[$b\]"]
    }
  } else {
    set rx_inputs [get_ports "rx_rst_ni rx_valid_i rx_data_i*"]
  }
  set_input_delay -max [expr {0.4 * $rx_period}] -clock rx_clk$l $rx_inputs
  set_input_delay -min [expr {0.05 * $rx_period}] -clock rx_clk$l $rx_inputs
}

# The channel number is a strap that is tied off on the chip and never changes after
# power-up, so no path from it is timed. Its port delays above stay for completeness.
set strap [get_ports -quiet channel_id_i*]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}

# LINK CLOCK CROSSINGS
# The receive clocks are asynchronous to the core clock. Every crossing, in both
# directions, is bounded to 1500 ps of data path, because the Gray-coded counts need every
# bit to reach its first synchronizer flop within one destination period of the others.
# The other crossings (elastic-buffer entries and the held marker fields) are sampled at
# least two core periods after they change, so the same bound leaves them ample margin.
# The bound is set between clocks, not named flops, because flat synthesis renames flops
# after the nets they drive. Hold is not checked across the crossings, and no clock group
# is declared, since a group would also remove the maximum delays.
for {set l 0} {$l < $rx_count} {incr l} {
  set_max_delay 1500 -ignore_clock_latency -from [get_clocks rx_clk$l] -to [get_clocks core_clk]
  set_max_delay 1500 -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks rx_clk$l]
  set_false_path -hold -from [get_clocks rx_clk$l] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks rx_clk$l]
}

# FALLING-EDGE MARKER STAGE
# Each link samples its marker toggle on both core clock edges. The falling-edge flops
# are captured by the crossing bound above like the rising-edge ones. The last of them
# feeds a rising-edge flop, and that path is timed over half a period (1041 ps) by the
# core clock itself, so no exception is set on it. The falling-edge flops have no reset,
# so the core reset has no half-period path.
