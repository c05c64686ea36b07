set top $::env(ELAB_TOP)
set netlist $::env(ELAB_NETLIST)

# MACROS AS BLACK BOXES
set blackboxes {}
foreach library $::env(ELAB_LIBS) {
  yosys read_liberty -lib $library
  lappend blackboxes --blackboxed-module [file rootname [file tail $library]]
}

# READ AND FLATTEN
# Read as in synthesis, where arrays outside the wrappers stay flops.
yosys read_slang -D SYNTHESIS --no-implicit-memories {*}$blackboxes --top $top {*}$::env(ELAB_SOURCES)
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# LATCHES
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
puts "ELAB $top: no latch"

# LOOPS AND DRIVERS
yosys check -assert
puts "ELAB $top: no combinational loop and no multiply driven net"

# The slang frontend ties a variable that nothing assigns to a constant x, which check does
# not report, so such ties are searched for in the netlist.
yosys write_rtlil $netlist
set handle [open $netlist r]
set undriven {}
while {[gets $handle line] >= 0} {
  if {[regexp {^  connect (\S+).*[0-9]+'[01xz]*x} $line -> wire]} {
    lappend undriven $wire
  }
}
close $handle
if {[llength $undriven] > 0} {
  puts "ELAB $top: undriven [join $undriven { }]"
  error "undriven nets in $top"
}
puts "ELAB $top: no undriven net"

yosys tee -o [file rootname $netlist].stat stat

# PORT TO PORT PATHS
# The SDC gives every port 30% of the cycle outside the block, so no output may follow an
# input within a cycle. Flops and macros are removed and the input cone of the outputs checked.
yosys delete {t:$dff} {t:$adff} {t:$dffe} {t:$adffe} {t:$sdff} {t:$sdffe} {t:$sdffce} \
    {t:$aldff} {t:$aldffe} {t:$dffsr} {t:$dffsre} {t:$mem*} {t:fakeram*} {t:fakeregfile*}
yosys select -set output_cone o:* %ci*
yosys select -assert-none @output_cone i:* %i
puts "ELAB $top: no combinational path from an input port to an output port"
