source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(LATENCY_ODB) $::env(LATENCY_SDC)

# Latency at every flop of the unit's own tree, with placement parasitics after clock tree
# synthesis and with the extracted ones after the final report.
set_propagated_clock [all_clocks]
if {$::env(LATENCY_ODB) eq "6_final.odb" && [file exists $::env(RESULTS_DIR)/6_final.spef]} {
  log_cmd read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  log_cmd estimate_parasitics -placement
}

# The minimum input delay of a unit run holds one insertion delay for all corners. Hold is
# timed again here with the smallest latency measured at each corner in its place.
set input_ports [delete_from_list [all_inputs] [get_ports clk]]
# The report goes through a scratch file, as with_output_to_variable loses it.
set scratch $::env(REPORTS_DIR)/clock_latency.tmp
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner -digits 1 > $scratch
  set handle [open $scratch]
  set latency [read $handle]
  close $handle
  puts "CORNER $corner"
  puts $latency
  if {![regexp -line {^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$} $latency -> smallest largest]} {
    puts "latency $corner unparsed"
    continue
  }
  set_input_delay -min [expr {50 + $smallest}] -clock clk $input_ports
  set worst ""
  foreach path [find_timing_paths -path_delay min -scenes $corner -group_path_count 1 \
                  -endpoint_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  puts [format "latency %s smallest %.1f largest %.1f hold worst %.1f with input minimum %.1f" \
          $corner $smallest $largest $worst [expr {50 + $smallest}]]
}
file delete $scratch
