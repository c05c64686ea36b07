# CLOCK
# 384 MHz. Times are in ps, the unit of the standard cell libraries.
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# Every port is taken to meet a flop in the neighbouring block. That block uses 30% of the
# cycle at the maximum, for its clock-to-output and the wiring on inputs, and for the wiring
# and its setup on outputs. At the minimum an input changes one clock-to-output (50 ps) after
# the edge, and an output may change at the edge because the wiring covers the neighbour's
# hold time. A unit laid out on its own gets the same budget on every port.
set input_ports [delete_from_list [all_inputs] [get_ports clk]]
set output_ports [all_outputs]
set port_delay_max [expr {0.3 * $clock_period}]

# A unit run propagates its own clock tree to the capturing flops but not to the launching
# flop in the neighbour, which hangs on the same tree. Its inputs therefore also get the
# smallest insertion delay measured at the flops of a unit tree, 88 ps (cal_regs routed, fast
# corner, syn/clock_latency.tcl). One figure serves both corners, so it is the fast corner's.
# The top level has no such delay, because the top assembly times the real paths between
# units, nor does make synth, which times data pins before placement.
set unit_insertion_min [expr {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "cal_fce" ? 88 : 0}]

set_input_delay -max $port_delay_max -clock clk $input_ports
set_input_delay -min [expr {50 + $unit_insertion_min}] -clock clk $input_ports
set_output_delay -max $port_delay_max -clock clk $output_ports
set_output_delay -min 0 -clock clk $output_ports

# RESET
# The top-level reset is asynchronous and only reaches the two synchronizer flops, which
# retime its deassertion to clk, so its path to them is false. A unit has no synchronizer
# and its rst_n is the synchronized reset, timed for recovery and removal like any input.
set reset_synchronizer [get_cells -quiet -regexp {u_rst_sync\..*}]
if {[llength $reset_synchronizer] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_synchronizer
}
