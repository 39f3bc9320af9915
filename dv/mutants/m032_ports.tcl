# m032_wrap repeats the port declarations of tkd_sch by hand, and .* leaves a port
# that only tkd_sch has unconnected without an error. Stop the proof instead.
proc port_decls {path rename} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  set decls [dict create]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(input|output)\s+(?:wire|reg)?\s*(\[[^\]]*\])?\s*(\w+)\s*;} $line -> dir range name]} {
      if {[dict exists $rename $name]} {
        set name [dict get $rename $name]
      }
      dict set decls $name [string trim "$dir $range"]
    }
  }
  if {[dict size $decls] == 0} {
    error "m032: no port declarations found in $path"
  }
  return $decls
}

set sch [port_decls gold/rtl/sch/tkd_sch.v [dict create sch_llr_close_lane close_lane_seen]]
set wrap [port_decls m032_wrap.v [dict create]]
set problems {}
dict for {name decl} $sch {
  if {![dict exists $wrap $name]} {
    lappend problems "tkd_sch port $name ($decl) is missing in m032_wrap.v"
  } elseif {[dict get $wrap $name] ne $decl} {
    lappend problems "port $name is '$decl' in tkd_sch but '[dict get $wrap $name]' in m032_wrap.v"
  }
}
dict for {name decl} $wrap {
  if {![dict exists $sch $name]} {
    lappend problems "m032_wrap.v port $name ($decl) is not a port of tkd_sch"
  }
}
if {[llength $problems] > 0} {
  error "m032: the port list of m032_wrap.v no longer matches tkd_sch, update the wrapper:\n[join $problems "\n"]"
}
puts "m032: m032_wrap.v matches the [dict size $sch] ports of tkd_sch"
