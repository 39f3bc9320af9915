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
set ::tkd_budget_patterns [list]
foreach {pattern in_max out_max} {s_axil_* 0.60 0.60 m_axi_* 0.60 0.60 adc_t* 0.40 0.40 irq 0.50 0.50} {
  lappend ::tkd_budget_patterns $pattern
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

# handshakes with logic on both sides of a unit boundary, as the output delay
# at the driving unit and the input delay at the receiving unit. Each pair adds
# up to one period, so the unit runs together time the path through both units.
# A port-to-port path of a unit is allowed only between ports of this table or
# of the table above, which syn/sta.tcl checks.
foreach {port out_max in_max} {
  cap_tim_ready       0.82 0.18
  tim_cap_pop         0.56 0.44
  tim_cap_lane        0.56 0.44
  sch_tim_replay      0.85 0.15
  cap_sch_ana_busy    0.82 0.18
  cyc_sch_job_ready   0.75 0.25
  sch_cyc_job_valid   0.75 0.25
  sch_cap_ana_start   0.40 0.60
  reg_sch_lane_reset  0.85 0.15
  sch_llr_close_valid 0.50 0.50
  sch_llr_close_lane  0.50 0.50
  reg_dma_lane_reset  0.85 0.15
  dma_reg_drop        0.45 0.55
} {
  if {abs($out_max + $in_max - 1.0) > 1e-6} {
    error "constraints: budgets of $port add up to [expr {$out_max + $in_max}] periods"
  }
  set in_ports [get_ports -quiet $port -filter "direction == input"]
  set out_ports [get_ports -quiet $port -filter "direction == output"]
  if {[llength $in_ports] > 0} {
    set_input_delay -max [expr {$in_max * $period}] -clock clk $in_ports
  }
  if {[llength $out_ports] > 0} {
    set_output_delay -max [expr {$out_max * $period}] -clock clk $out_ports
  }
  lappend ::tkd_budget_patterns $port
}

# the shared reciprocal of the top glue acknowledges the tkd_sch request in the
# cycle it is raised. The request leaves tkd_sch by 0.15 of the period, so the
# acknowledgement, after at most 0.10 of pick logic in the glue, still meets
# the input budget of 0.25 of every unit that shares the reciprocal
set_output_delay -max [expr {0.85 * $period}] -clock clk [get_ports -quiet sch_recip_req]
lappend ::tkd_budget_patterns sch_recip_req

# the block reset is asynchronous and reaches only the synchronizer, so it is
# not timed. a unit's rst_n is the synchronizer output, timed in the layout
# (TKD_LAYOUT) once its tree is buffered and left out before placement, where
# the tree is one unbuffered net
set reset_port [get_ports rst_n]
if {[current_design] == "tkd_top"} {
  set_input_delay -max [expr {0.50 * $period}] -clock clk $reset_port
  set_false_path -from $reset_port
  if {![info exists ::env(TKD_LAYOUT)]} {
    set reset_tree [get_nets -quiet rst_n_sync]
    if {[llength $reset_tree] != 1} {
      error "constraints: no synchronized reset net rst_n_sync in tkd_top"
    }
    set_false_path -through $reset_tree
  }
} elseif {![info exists ::env(TKD_LAYOUT)]} {
  set_false_path -from $reset_port
}
