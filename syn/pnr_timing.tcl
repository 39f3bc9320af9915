source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/7_corners.rpt w]

# worst setup and hold slack of each corner, recovery and removal included
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "corner $corner $check none"
    } else {
      set slack [get_property [lindex $paths 0] slack]
      puts $report [format "corner %s %s %.2f" $corner $check $slack]
    }
  }
}

# signal nets with a driver and a load but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

with_output_to_variable text {check_setup -unconstrained_endpoints}
set unconstrained 0
foreach line [split $text "\n"] {
  if {[regexp {There (?:is|are) (\d+) unconstrained endpoints?} $line -> count]} {
    incr unconstrained $count
  } elseif {[string trim $line] != ""} {
    puts $report "check_setup $line"
  }
}
puts $report "unconstrained $unconstrained"
close $report
