if {![info exists ::env(TKD_EARLY_CLOCK_PORTS)] || [llength $::env(TKD_EARLY_CLOCK_PORTS)] == 0} {
  error "early clock: TKD_EARLY_CLOCK_PORTS names no port"
}
set block [ord::get_db_block]

# root buffer
set clock_port [$block findBTerm clk]
if {$clock_port == "NULL"} {
  error "early clock: no clk port"
}
set root_sinks [[$clock_port getNet] getITerms]
if {[llength $root_sinks] != 1} {
  error "early clock: clk drives [llength $root_sinks] pins, expected the root buffer alone"
}
set root_buffer [[lindex $root_sinks 0] getInst]
set root_net ""
foreach iterm [$root_buffer getITerms] {
  if {[$iterm isOutputSignal] && [$iterm getNet] != "NULL"} {
    set root_net [$iterm getNet]
  }
}
if {$root_net == ""} {
  error "early clock: root buffer [$root_buffer getName] drives no net"
}

# driving flip-flops
set flops {}
foreach pattern $::env(TKD_EARLY_CLOCK_PORTS) {
  set matched 0
  foreach port [$block getBTerms] {
    if {![string match $pattern [$port getName]]} {
      continue
    }
    incr matched
    set net [$port getNet]
    while {1} {
      set driver [$net getFirstOutput]
      if {$driver == "NULL"} {
        error "early clock: net [$net getName] of [$port getName] has no driver"
      }
      set inst [$driver getInst]
      if {[[$inst getMaster] isSequential]} {
        lappend flops $inst
        break
      }
      set inputs {}
      foreach iterm [$inst getITerms] {
        if {[$iterm isInputSignal] && [$iterm getNet] != "NULL"} {
          lappend inputs $iterm
        }
      }
      if {[llength $inputs] != 1} {
        error "early clock: [$port getName] is driven by [$inst getName]\
          ([[$inst getMaster] getName]), which is neither a buffer nor a flip-flop"
      }
      set net [[lindex $inputs 0] getNet]
    }
  }
  if {$matched == 0} {
    error "early clock: $pattern matches no port"
  }
}

# A leaf of the clock tree switches about 300 ps after the edge, which leaves too little of
# a 0.15 period output budget for the flip-flop, so these flip-flops take the root buffer output.
foreach flop [lsort -unique $flops] {
  set clock_pin [$flop findITerm CLK]
  if {$clock_pin == "NULL" || [$clock_pin getNet] == "NULL"} {
    error "early clock: [$flop getName] has no connected CLK pin"
  }
  puts "early clock: [$flop getName] from [[$clock_pin getNet] getName] to [$root_net getName]"
  $clock_pin disconnect
  $clock_pin connect $root_net
}
