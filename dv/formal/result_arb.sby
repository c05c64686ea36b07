[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top cal_result_arb cal_pkg.sv cal_cache_pkg.sv cal_result_arb.sv cal_result_arb_formal.sv
hierarchy -top cal_result_arb
setundef -undriven -anyconst
prep -top cal_result_arb

[files]
rtl/cal_pkg.sv
rtl/cal_cache_pkg.sv
rtl/cal_result_arb.sv
dv/formal/cal_result_arb_formal.sv
