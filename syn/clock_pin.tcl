set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]

# FLOP CENTRE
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

# NEAREST EDGE
# The flop tree is rooted at the centre of the flops. A clock pin across the die from it, as
# the pin placer chose for cal_flow_cache, put about 166 ps (BC) more into every flop's
# clock path.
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
