# The slang frontend puts on every instance of a black box each parameter that it meets in
# the module body, the localparams of generate blocks and the genvars included, with the
# value of the last loop pass. The netlist reader of OpenROAD takes no named parameter
# values and stops with STA-0171, so the parameters are removed here, before the netlist is
# written. A block is laid out once, with its default parameters, and its instances must
# keep them.
set boxes [tee -q -s result.string select -list-mod =A:blackbox =A:whitebox =A:liberty_cell]

foreach box [lsort -unique [split [string trim $boxes] "\n"]] {
  set dump [tee -q -s result.string dump t:$box r:* %i]
  if {[string trim $dump] eq ""} {
    continue
  }

  set names {}
  foreach {match name} [regexp -all -inline -line {^\s*parameter\s+\\(\S+)\s} $dump] {
    if {[lsearch -exact $names $name] < 0} {
      lappend names $name
    }
  }
  if {[llength $names] == 0} {
    error "instances of black box $box hold parameters that were not read"
  }
  puts "Black box $box, parameters removed from its instances: [join $names {, }]"
  set arguments {}
  foreach name $names {
    lappend arguments -unset $name
  }
  setparam {*}$arguments t:$box r:* %i

  if {[string trim [tee -q -s result.string select -list t:$box r:* %i]] ne ""} {
    error "instances of black box $box still hold parameters"
  }
}
