define_corners WC BC
foreach lib $::env(LDR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(LDR_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(LDR_RESULTS)/6_final.odb
read_sdc $::env(LDR_RESULTS)/6_final.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [all_clocks]
read_spef $::env(LDR_RESULTS)/6_final.spef

set report [open $::env(LDR_REPORT) w]

# SLACK PER CORNER AND CLOCK PAIR
foreach corner {WC BC} {
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      foreach {check delay} {setup max hold min} {
        set paths [find_timing_paths -corner $corner -path_delay $delay -from $launch \
          -to $capture -group_path_count 1]
        set pair "[get_name $launch] [get_name $capture]"
        if {[llength $paths] == 0} {
          puts $report "$check $corner $pair none"
          continue
        }
        set path [lindex $paths 0]
        puts $report [format "%s %s %s %.1f %s %s" $check $corner $pair \
          [get_property $path slack] [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
      }
    }
  }
}

# UNROUTED NETS
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# UNTIMED ENDPOINTS
with_output_to_variable checks {
  check_setup -verbose -no_clock -unconstrained_endpoints -loops
}
foreach line [split $checks "\n"] {
  if {[string trim $line] ne ""} {
    puts $report "check $line"
  }
}
puts $report "end"
close $report
