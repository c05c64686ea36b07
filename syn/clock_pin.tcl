# CLOCK PIN
# The clock pin goes on the die edge nearest the centre of the flops, as they stand after
# placement without pins. The register tree is rooted there, and a pin across the die from
# it (a corner of cal_flow_cache) put 170 ps of wire into every clock path.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]

set flops 0
set x_sum 0.0
set y_sum 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isSequential] && ![$master isBlock]} {
    set box [$inst getBBox]
    set x_sum [expr {$x_sum + ([$box xMin] + [$box xMax]) / 2.0}]
    set y_sum [expr {$y_sum + ([$box yMin] + [$box yMax]) / 2.0}]
    incr flops
  }
}

if {$flops > 0} {
  set x [expr {$x_sum / $flops}]
  set y [expr {$y_sum / $flops}]
  set edges [list \
    [list [expr {$x - [$die xMin]}] [$die xMin] $y M4] \
    [list [expr {[$die xMax] - $x}] [$die xMax] $y M4] \
    [list [expr {$y - [$die yMin]}] $x [$die yMin] M5] \
    [list [expr {[$die yMax] - $y}] $x [$die yMax] M5]]
  lassign [lindex [lsort -real -index 0 $edges] 0] distance pin_x pin_y layer
  set size [expr {$layer eq "M4" ? {0.084 0.024} : {0.024 0.084}}]
  place_pin -pin_name clk -layer $layer -pin_size $size -force_to_die_boundary \
    -location [list [expr {$pin_x / $dbu}] [expr {$pin_y / $dbu}]]
}
