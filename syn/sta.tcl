foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach lib [glob -nocomplain $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib] {
  read_liberty $lib
}
foreach netlist $::env(TKD_NETLIST) {
  read_verilog $netlist
}
link_design $::env(TKD_TOP)
read_sdc [file join [file dirname [info script]] constraints.sdc]
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max
report_wns
report_tns
report_worst_slack -max

# a path from an input to an output of the unit is allowed only between ports
# that syn/constraints.sdc gives a budget, the default budgets assume a
# flip-flop of the neighbouring unit on the far side
proc budgeted {port} {
  set name [regsub {\[[0-9]+\]$} [get_full_name $port] ""]
  foreach pattern $::tkd_budget_patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set free_inputs [list]
set all_data_inputs [list]
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] == "rst_n"} {
    continue
  }
  lappend all_data_inputs $port
  if {![budgeted $port]} {
    lappend free_inputs $port
  }
}
set free_outputs [list]
foreach port [all_outputs] {
  if {![budgeted $port]} {
    lappend free_outputs $port
  }
}

# names are taken at once, because the next search frees the paths of the last one
proc port_paths {from to} {
  set names [list]
  foreach path_end [find_timing_paths -from $from -to $to -path_delay max -group_path_count 10 \
      -endpoint_path_count 1] {
    set pins [[$path_end path] pins]
    lappend names "[get_full_name [lindex $pins end]] to [get_full_name [lindex $pins 0]]"
  }
  return $names
}

set through [list]
if {[llength $free_inputs] > 0 && [llength [all_outputs]] > 0} {
  lappend through {*}[port_paths $free_inputs [all_outputs]]
}
if {[llength $all_data_inputs] > 0 && [llength $free_outputs] > 0} {
  lappend through {*}[port_paths $all_data_inputs $free_outputs]
}
foreach path [lsort -unique $through] {
  puts "port check: path from $path without a budget"
}
if {[llength $through] > 0} {
  exit 1
}
puts "port check: [llength $free_inputs] inputs and [llength $free_outputs] outputs without a budget, no path between ports outside the budgets"

# whole block: worst path through the ports of each unit, so paths between units show
if {[info exists ::env(TKD_UNITS)]} {
  foreach unit $::env(TKD_UNITS) {
    set instance [get_cells -quiet u_[string range $unit 4 end]]
    if {[llength $instance] == 0} {
      puts "unit $unit: no instance"
      exit 1
    }
    puts "unit $unit: paths through its ports"
    report_checks -path_delay max -through [get_pins -of_objects $instance] -format end
  }

  # handshakes that cross units without a flip-flop, each loop from its first to its last unit pin
  proc unit_pins {patterns} {
    set pins [list]
    foreach pattern $patterns {
      set found [get_pins -quiet $pattern]
      if {[llength $found] == 0} {
        puts "handshake: no pin $pattern"
        exit 1
      }
      lappend pins {*}$found
    }
    return $pins
  }
  foreach {name from to} {
    "tkd_cap through tkd_tim to tkd_cap" {u_cap/cap_tim_ready*} {u_cap/tim_cap_pop* u_cap/tim_cap_lane*}
    "tkd_sch through the reciprocal pick" {u_sch/sch_recip_req} {u_sch/recip_sch_ack u_cyc/recip_cyc_ack u_cum/recip_cum_ack}
    "every request through the reciprocal pick" {u_sch/sch_recip_req u_cyc/cyc_recip_req u_cum/cum_recip_req} {u_sch/recip_sch_ack u_cyc/recip_cyc_ack u_cum/recip_cum_ack}
    "tkd_cap through tkd_sch to tkd_cap" {u_cap/cap_sch_ana_busy*} {u_cap/sch_cap_ana_start*}
    "tkd_cyc through tkd_sch to tkd_cap" {u_sch/cyc_sch_job_ready*} {u_cap/sch_cap_ana_start*}
    "tkd_sch to tkd_cyc" {u_cyc/sch_cyc_job_valid*} {}
    "tkd_sch to tkd_tim" {u_tim/sch_tim_replay*} {}
    "tkd_reg through tkd_sch to tkd_llr" {u_sch/reg_sch_lane_reset*} {u_llr/sch_llr_close_valid* u_llr/sch_llr_close_lane*}
    "tkd_reg through tkd_dma to tkd_reg" {u_dma/reg_dma_lane_reset*} {u_dma/dma_reg_drop*}
  } {
    puts "handshake $name:"
    if {$to == ""} {
      report_checks -path_delay max -through [unit_pins $from]
    } else {
      report_checks -path_delay max -through [unit_pins $from] -through [unit_pins $to]
    }
  }
}

# the synthesis acceptance, no negative slack before placement
set worst [worst_slack -max]
puts [format "worst slack %.1f ps" $worst]
if {$worst < 0} {
  puts "sta: negative slack"
  exit 1
}
