[tasks]
full
slots8

[options]
mode prove

[engines]
abc pdr

[script]
full: read_slang --top cal_tracker_pool cal_pkg.sv cal_tracker_pkg.sv cal_tracker_pick.sv cal_tracker_pool.sv cal_tracker_pool_formal.sv
slots8: read_slang -D CAL_FORMAL_POOL_SLOTS=8 --top cal_tracker_pool cal_pkg.sv cal_tracker_pkg.sv cal_tracker_pick.sv cal_tracker_pool.sv cal_tracker_pool_formal.sv
prep -top cal_tracker_pool

[files]
rtl/cal_pkg.sv
rtl/cal_tracker_pkg.sv
rtl/cal_tracker_pick.sv
rtl/cal_tracker_pool.sv
dv/formal/cal_tracker_pool_formal.sv
