foreach lib $::env(LDR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(LDR_NETLIST)
link_design $::env(DESIGN_NAME)

# Every input and output is put on one virtual clock with no budget and no exception, so
# that any combinational path between two ports shows up as a timed path.
set period 10000
create_clock -name port_clock -period $period
set inputs {}
foreach port [all_inputs] {
  if {![regexp {^(clk_i|rx_clk_i)(\[\d+\])?$} [get_full_name $port]]} {
    lappend inputs $port
  }
}
set_input_delay 0 -clock port_clock $inputs
set_output_delay 0 -clock port_clock [all_outputs]

# Input buses by name, so that a bus is queried once
set buses {}
foreach port $inputs {
  regsub {\[\d+\]$} [get_full_name $port] {} bus
  if {[lsearch -exact $buses $bus] < 0} {
    lappend buses $bus
  }
}

# Outputs reached from any input, then the input buses behind each of them
set reached {}
foreach path [find_timing_paths -from $inputs -to [all_outputs] -group_path_count 100000 \
    -endpoint_path_count 1] {
  set pin [get_property $path endpoint]
  dict set reached [get_full_name $pin] $pin
}

set report [open $::env(LDR_REPORT) w]
foreach output [lsort -dictionary [dict keys $reached]] {
  set sources {}
  foreach bus $buses {
    set bits [get_ports -quiet "$bus $bus\\\[*\\\]"]
    set paths [find_timing_paths -from $bits -to [dict get $reached $output] \
      -group_path_count 1]
    if {[llength $paths] > 0} {
      set path [lindex $paths 0]
      lappend sources [format "%s:%.0f" $bus [expr {$period - [get_property $path slack]}]]
    }
  }
  puts $report "path $output $sources"
}
puts $report "end"
close $report
