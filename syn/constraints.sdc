# one clock at the adc sample rate, times in ps
set period 2222
create_clock -name clk -period $period [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# unit ports face registered neighbours inside the block
set_input_delay -max [expr {0.25 * $period}] -clock clk $inputs
set_input_delay -min [expr {0.05 * $period}] -clock clk $inputs
set_output_delay -max [expr {0.25 * $period}] -clock clk $outputs
set_output_delay -min 0 -clock clk $outputs

# top level bus ports, as in the interface specification's port delay table.
# opensta names the directions input and output; a pattern that matches a port
# which neither filter selects stops the run, and at tkd_top every pattern must match
foreach {pattern in_max out_max} {s_axil_* 0.60 0.60 m_axi_* 0.60 0.60 adc_t* 0.40 0.40 irq 0.50 0.50} {
  set all_ports [get_ports -quiet $pattern]
  set in_ports [get_ports -quiet $pattern -filter "direction == input"]
  set out_ports [get_ports -quiet $pattern -filter "direction == output"]
  if {[llength $in_ports] + [llength $out_ports] != [llength $all_ports]} {
    error "constraints: $pattern matches [llength $all_ports] ports, [llength $in_ports] in and [llength $out_ports] out"
  }
  if {[current_design] == "tkd_top" && [llength $all_ports] == 0} {
    error "constraints: $pattern matches no port of tkd_top"
  }
  if {[llength $in_ports] > 0} {
    set_input_delay -max [expr {$in_max * $period}] -clock clk $in_ports
    set_input_delay -min [expr {0.05 * $period}] -clock clk $in_ports
  }
  if {[llength $out_ports] > 0} {
    set_output_delay -max [expr {$out_max * $period}] -clock clk $out_ports
    set_output_delay -min 0 -clock clk $out_ports
  }
}

# the block reset is asynchronous and reaches only the synchronizer, so it is
# not timed. a unit's rst_n is the synchronizer output, timed in the layout
# (TKD_LAYOUT) once its tree is buffered and left out before placement, where
# the tree is one unbuffered net
set reset_port [get_ports rst_n]
if {[current_design] == "tkd_top"} {
  set_input_delay -max [expr {0.50 * $period}] -clock clk $reset_port
  set_false_path -from $reset_port
} elseif {![info exists ::env(TKD_LAYOUT)]} {
  set_false_path -from $reset_port
}
