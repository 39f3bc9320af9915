# clock pin of a unit layout, sourced by the flow before pin placement (PRE_IO_PLACEMENT_TCL).
# Clock tree synthesis roots the register tree at the centre of the flip-flops, so the clock pin
# goes to the nearest point of the die edge. Left to the pin placer, the pin lands anywhere on
# the edge, and the long unbuffered wire to the root adds to the insertion delay of every sink.
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]

set x_min 1e30
set y_min 1e30
set x_max -1e30
set y_max -1e30
foreach cell [all_registers -cells] {
  set box [[sta::sta_to_db_inst $cell] getBBox]
  set x_min [expr {min($x_min, [$box xMin])}]
  set y_min [expr {min($y_min, [$box yMin])}]
  set x_max [expr {max($x_max, [$box xMax])}]
  set y_max [expr {max($y_max, [$box yMax])}]
}
if {$x_min > $x_max} {
  error "clock pin: no flip-flop in [$block getName]"
}
set center_x [expr {($x_min + $x_max) / 2.0}]
set center_y [expr {($y_min + $y_max) / 2.0}]

set die [$block getDieArea]
set edges [list \
  [list [expr {$center_y - [$die yMin]}] $::env(IO_PLACER_V) $center_x [$die yMin]] \
  [list [expr {[$die yMax] - $center_y}] $::env(IO_PLACER_V) $center_x [$die yMax]] \
  [list [expr {$center_x - [$die xMin]}] $::env(IO_PLACER_H) [$die xMin] $center_y] \
  [list [expr {[$die xMax] - $center_x}] $::env(IO_PLACER_H) [$die xMax] $center_y]]
lassign [lindex [lsort -real -index 0 $edges] 0] distance layer_name x y

# a pin of minimum width and of the length that meets the minimum area of its layer
set layer [[ord::get_db_tech] findLayer [lindex $layer_name 0]]
set width [expr {double([$layer getWidth]) / $units}]
set length [expr {max($width, [$layer getArea] / $width)}]

foreach clock [all_clocks] {
  foreach port [get_property $clock sources] {
    place_pin -pin_name [get_full_name $port] -layer [$layer getName] \
      -location [list [expr {double($x) / $units}] [expr {double($y) / $units}]] \
      -pin_size [list $width $length] -force_to_die_boundary
  }
}
