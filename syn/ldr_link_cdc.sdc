# Clock-domain crossings of the three ldr_link instances. Units are picoseconds.
# The clocks are created by the block constraints: clk_i at 2083 ps and one receive
# clock per link on rx_clk_i[0..2], asynchronous to clk_i. No clock group is declared
# between them, because a false path would override the maximum delays below.

set core_period 2083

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
