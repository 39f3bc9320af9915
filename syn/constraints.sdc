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

# top level bus ports, as in the interface specification's port delay table
foreach {pattern in_max out_max} {s_axil_* 0.60 0.60 m_axi_* 0.60 0.60 adc_t* 0.40 0.40 irq 0.50 0.50} {
  set in_ports [get_ports -quiet $pattern -filter "direction == in"]
  set out_ports [get_ports -quiet $pattern -filter "direction == out"]
  if {[llength $in_ports] > 0} {
    set_input_delay -max [expr {$in_max * $period}] -clock clk $in_ports
    set_input_delay -min [expr {0.05 * $period}] -clock clk $in_ports
  }
  if {[llength $out_ports] > 0} {
    set_output_delay -max [expr {$out_max * $period}] -clock clk $out_ports
    set_output_delay -min 0 -clock clk $out_ports
  }
}

# the reset port only reaches the synchronizer, and the reset tree is
# unbuffered before placement, so only data pins are timed
set_false_path -from [get_ports rst_n]
