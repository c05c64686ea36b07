[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top cal_miss_tracker cal_pkg.sv cal_tracker_pkg.sv cal_tracker_pick.sv cal_tracker_arbiter.sv cal_tracker_pool.sv cal_miss_tracker.sv cal_miss_tracker_formal.sv
hierarchy -top cal_miss_tracker
setundef -undriven -anyconst
prep -top cal_miss_tracker

[files]
rtl/cal_pkg.sv
rtl/cal_tracker_pkg.sv
rtl/cal_tracker_pick.sv
rtl/cal_tracker_arbiter.sv
rtl/cal_tracker_pool.sv
rtl/cal_miss_tracker.sv
dv/formal/cal_miss_tracker_formal.sv
