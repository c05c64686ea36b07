set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# TIMING PER CORNER
# The search returns the worst path of each path group (the clock and the asynchronous checks)
# in group order, so the worst of them is taken by value. Total negative slack sums the worst
# path to each failing endpoint.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
                    -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $signoff "$check $corner worst none"
    } else {
      puts $signoff [format "%s %s worst %.1f" $check $corner $worst]
    }
    set total 0.0
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
      set total [expr {$total + [get_property $path slack]}]
    }
    puts $signoff [format "%s %s tns %.1f" $check $corner $total]
  }
}

# PATHS BETWEEN BLOCKS
# A run that places blocks also reports the worst path from each block to each other block,
# so that the wiring between units shows apart from the overall worst path, which may lie
# at a port. A path is assigned to the blocks of its start and end pins.
set placed {}
if {[info exists ::env(BLOCKS)]} {
  foreach instance [[ord::get_db_block] getInsts] {
    if {[[$instance getMaster] getName] in $::env(BLOCKS)} {
      lappend placed [$instance getName]
    }
  }
}
if {[llength $placed] > 1} {
  set block_inputs [get_pins -of_objects [get_cells $placed] -filter "direction == input"]
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set pairs [dict create]
      foreach path [find_timing_paths -path_delay $delay -scenes $corner -to $block_inputs \
                      -group_path_count 1000000 -endpoint_path_count 1] {
        set from [file dirname [get_full_name [get_property $path startpoint]]]
        set to [file dirname [get_full_name [get_property $path endpoint]]]
        if {$from ni $placed || $from eq $to} {
          continue
        }
        set slack [get_property $path slack]
        if {![dict exists $pairs "$from $to"] || $slack < [dict get $pairs "$from $to"]} {
          dict set pairs "$from $to" $slack
        }
      }
      dict for {pair slack} $pairs {
        puts $signoff [format "%s %s between %s %s worst %.1f" $check $corner {*}$pair $slack]
      }
    }
  }
}

# POWER PER CORNER
# The report goes to a scratch file and is read back, because with_output_to_variable
# loses the output of report_power inside a loop.
set scratch $::env(REPORTS_DIR)/6_signoff_power.tmp
foreach corner $::env(CORNERS) {
  report_power -corner $corner > $scratch
  set handle [open $scratch]
  set power [read $handle]
  close $handle
  if {[regexp -line {^Total\s+\S+\s+\S+\s+\S+\s+(\S+)} $power -> total]} {
    puts $signoff "power $corner $total"
  }
}
file delete $scratch

# AREA AND MACROS
# Fillers, tap cells and end caps are left out, as they would bring utilization to 100%.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cell_area 0.0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $signoff [format "area %.1f" [expr {$cell_area / $micron / $micron}]]
puts $signoff [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $signoff "macros $macros"

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "unrouted $unrouted"

close $signoff
