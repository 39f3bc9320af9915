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
}
