# Block constraints of ldr_top. Units are picoseconds.
set core_period 2083
set rx_period 2083

create_clock -name core_clk -period $core_period [get_ports clk_i]
for {set l 0} {$l < 3} {incr l} {
  create_clock -name rx_clk$l -period $rx_period [get_ports "rx_clk_i\[$l\]"]
}

# Port budgets: 40% of the period outside the block on both sides, and a hold
# requirement of 5% so that no port path is left without a minimum delay.
set core_inputs [get_ports {rst_ni channel_id_i* s_axi_*_i* apb_*_i* s_axis_*_i* \
  m_axis_tready_i irq_req_i*}]
set_input_delay -max [expr 0.4 * $core_period] -clock core_clk $core_inputs
set_input_delay -min [expr 0.05 * $core_period] -clock core_clk $core_inputs
set_output_delay -max [expr 0.4 * $core_period] -clock core_clk [all_outputs]
set_output_delay -min [expr -0.05 * $core_period] -clock core_clk [all_outputs]

# The channel number is a strap that is tied off on the chip and never changes after
# power-up, so no path from it is timed. Its port delays above stay for completeness.
set_false_path -from [get_ports channel_id_i*]

for {set l 0} {$l < 3} {incr l} {
  set rx_inputs [get_ports "rx_rst_ni\[$l\] rx_valid_i\[$l\] rx_data_i\[$l\]*"]
  set_input_delay -max [expr 0.4 * $rx_period] -clock rx_clk$l $rx_inputs
  set_input_delay -min [expr 0.05 * $rx_period] -clock rx_clk$l $rx_inputs
}

# Clock-domain crossings of the three links. No clock group is declared between the
# core and receive clocks, because a false path would override the maximum delays below.

foreach link {u_link0 u_link1 u_link2} {

  # Gray-coded counts. Every bit must reach its first synchronizer flop within one
  # destination period of the others, so that a sample sees at most one bit in transit.
  foreach sync {u_sync_written u_sync_crc u_sync_release} {
    set_max_delay 1500 -ignore_clock_latency \
      -from [get_cells "$link/$sync/src_gray_q*"] \
      -to [get_cells "$link/$sync/g_bit*/u_sync/stage_q*"]
  }

  # Marker toggle and alignment state into their synchronizers.
  foreach sync {u_sync_marker u_sync_aligned} {
    set_max_delay 1500 -ignore_clock_latency \
      -to [get_cells "$link/$sync/stage_q*"]
  }

  # Elastic-buffer entries into the release registers. An entry is written at least two
  # core periods before a release can sample it, because its written count must first
  # pass both synchronizer stages. One period leaves a whole period of margin.
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_cells "$link/u_ebuf/entry_q*"] \
    -to [get_cells "$link/rd_data_q* $link/rd_ok_q* $link/missing_q*"]

  # Marker fields held on the receive side. They change only with the toggle, which
  # passes two synchronizer stages before any core register samples them.
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_cells "$link/u_rx/hold_q*"] \
    -to [get_cells "$link/marker_q* $link/arrive_q* $link/cur_* $link/prev_* \
      $link/rd_data_q* $link/rd_ok_q* $link/missing_q* $link/release_target_q*"]
}
