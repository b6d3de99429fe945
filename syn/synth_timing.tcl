foreach lib $::env(LDR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(LDR_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# The resets are synchronous and reach the flops through logic, but their nets are not
# buffered until placement. Paths from the reset ports are left to the layout timing.
set_false_path -from [get_ports {rst_ni rx_rst_ni*}]

set report [open $::env(LDR_REPORT) w]

# SETUP PER CLOCK
foreach clock [all_clocks] {
  set name [get_name $clock]
  set paths [find_timing_paths -path_delay max -to $clock -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $report "setup $name none"
    continue
  }
  set path [lindex $paths 0]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $report [format "setup %s %.1f %s %s" $name [get_property $path slack] $start $end]
}
puts $report "end"
close $report
