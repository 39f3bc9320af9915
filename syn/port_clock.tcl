# POST_CTS_TCL of a unit whose handshake outputs leave less of the period than the insertion delay of the
# tree plus a clock-to-output. The flip-flops that launch those ports move from their leaf buffer to the
# deepest net of their own clock path that the clock reaches within TKD_PORT_CLOCK_LATENCY ps at the slow
# corner, or to the clock port net. They then launch early into the unit too, so hold is repaired again.

set port_patterns $::env(TKD_PORT_CLOCK_PORTS)
set latency_limit $::env(TKD_PORT_CLOCK_LATENCY)

proc port_clock_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      return $iterm
    }
  }
  return ""
}

proc port_clock_arrival {iterm} {
  set pin [get_pins [[$iterm getInst] getName]/[[$iterm getMTerm] getName]]
  return [get_property $pin arrival_max_rise]
}

# the clock path of a flip-flop runs through single-input buffers up to the clock port
proc port_clock_tap {clock_iterm limit} {
  set net [$clock_iterm getNet]
  while {1} {
    set driver [port_clock_driver $net]
    if {$driver == ""} {
      return $net
    }
    if {[port_clock_arrival $driver] <= $limit} {
      return $net
    }
    set inputs [list]
    foreach iterm [[$driver getInst] getITerms] {
      if {[$iterm isInputSignal] && [$iterm getNet] != "NULL"} {
        lappend inputs $iterm
      }
    }
    if {[llength $inputs] != 1} {
      error "port_clock: [[$driver getInst] getName] in the clock path has [llength $inputs] inputs"
    }
    set net [[lindex $inputs 0] getNet]
  }
}

# launching flip-flops of the ports
set flops [dict create]
foreach pattern $port_patterns {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    error "port_clock: $pattern matches no port of $::env(DESIGN_NAME)"
  }
  foreach port $ports {
    set found 0
    foreach pin [get_fanin -to $port -startpoints_only -flat] {
      if {[get_property $pin is_register_clock]} {
        dict set flops $pin [get_full_name $port]
        incr found
      }
    }
    if {$found == 0} {
      error "port_clock: no flip-flop launches [get_full_name $port]"
    }
  }
}

set moves [list]
dict for {pin port} $flops {
  set clock_iterm [sta::sta_to_db_pin $pin]
  set before [get_property $pin arrival_max_rise]
  set tap [port_clock_tap $clock_iterm $latency_limit]
  lappend moves [list $pin $port $clock_iterm [[$clock_iterm getNet] getName] $tap $before]
}

foreach move $moves {
  lassign $move pin port clock_iterm old_net tap before
  $clock_iterm disconnect
  $clock_iterm connect $tap
}

estimate_parasitics -placement
foreach move $moves {
  lassign $move pin port clock_iterm old_net tap before
  puts [format "port_clock: %s (%s) from %s to %s, clock %.1f ps, was %.1f ps" [get_full_name $pin] $port \
    $old_net [$tap getName] [get_property $pin arrival_max_rise] $before]
}

repair_timing_helper
detailed_placement
check_placement -verbose
