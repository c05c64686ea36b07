[tasks]
width4
width8
width32

[options]
mode prove

[engines]
abc pdr

[script]
width4: read_slang -G WIDTH=4 --top cal_tracker_arbiter cal_tracker_pick.sv cal_tracker_arbiter.sv cal_tracker_arbiter_formal.sv
width8: read_slang -G WIDTH=8 --top cal_tracker_arbiter cal_tracker_pick.sv cal_tracker_arbiter.sv cal_tracker_arbiter_formal.sv
width32: read_slang -G WIDTH=32 --top cal_tracker_arbiter cal_tracker_pick.sv cal_tracker_arbiter.sv cal_tracker_arbiter_formal.sv
hierarchy -top cal_tracker_arbiter
setundef -undriven -anyconst
prep -top cal_tracker_arbiter

[files]
rtl/cal_tracker_pick.sv
rtl/cal_tracker_arbiter.sv
dv/formal/cal_tracker_arbiter_formal.sv
