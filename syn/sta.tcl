foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach lib [glob -nocomplain $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib] {
  read_liberty $lib
}
read_verilog $::env(TKD_NETLIST)
link_design $::env(TKD_TOP)
read_sdc [file join [file dirname [info script]] constraints.sdc]
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max
report_wns
report_tns
