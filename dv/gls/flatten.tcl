yosys -import

# CELL LIBRARY
# Standard cells come in with their logic functions and the memory macros as black boxes, so
# that only the macros are left as instances after flattening.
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

write_verilog -noattr $::env(GLS_FLAT)
