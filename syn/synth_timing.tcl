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

# SETUP PER CLOCK PAIR
# Paths within one clock and the crossings between clocks are reported apart, because a
# crossing is held to its maximum delay and would hide the worst path of its clock.
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    set paths [find_timing_paths -path_delay max -from $launch -to $capture -group_path_count 1]
    set pair "[get_name $launch] [get_name $capture]"
    if {[llength $paths] == 0} {
      puts $report "setup $pair none"
      continue
    }
    set path [lindex $paths 0]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $report [format "setup %s %.1f %s %s" $pair [get_property $path slack] $start $end]
  }
}
puts $report "end"
close $report
