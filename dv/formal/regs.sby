[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top cal_regs cal_pkg.sv cal_regs.sv cal_regs_formal.sv
prep -top cal_regs

[files]
rtl/cal_pkg.sv
rtl/cal_regs.sv
dv/formal/cal_regs_formal.sv
