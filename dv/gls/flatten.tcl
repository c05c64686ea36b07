yosys -import

# CELL LIBRARY
# Standard cells come in with their logic functions and the memory macros as black boxes. The
# units keep the hierarchy that synthesis gave them, and only the macros stay instances below.
foreach library $::env(GLS_CELL_LIBS) {
  read_liberty -ignore_miss_func $library
}
foreach library $::env(GLS_MACRO_LIBS) {
  read_liberty -lib $library
}

# NETLIST
read_verilog $::env(GLS_NETLIST)
hierarchy -check -top cal_fce
flatten
opt_clean -purge
stat

set flat $::env(GLS_NETLIST_DIR)/cal_fce_flat.v
write_verilog -noattr $flat

# ONE FILE PER MODULE
# Each unit is verilated on its own, so it goes into a file of its own under its RTL name.
set handle [open $flat]
set text [read $handle]
close $handle
regsub -all {\\(cal_[a-z_]+)\$cal_fce\.u_[a-z_]+ } $text {\1 } text

set starts [regexp -all -inline -indices -line {^module } $text]
lappend starts [list [string length $text] 0]
for {set index 0} {$index < [llength $starts] - 1} {incr index} {
  set first [lindex $starts $index 0]
  set last [expr {[lindex $starts [expr {$index + 1}] 0] - 1}]
  set body [string range $text $first $last]
  regexp {^module\s+([A-Za-z0-9_]+)} $body -> name
  set handle [open $::env(GLS_NETLIST_DIR)/$name.v w]
  puts -nonewline $handle $body
  close $handle
}
file delete $flat
