[tasks]
cut
full

[options]
mode prove

[engines]
abc pdr

[script]
cut: read_slang -D CAL_FORMAL_CUT_RELOC --top cal_update_ctrl cal_pkg.sv cal_search_pkg.sv cal_search_hash.sv cal_update_reloc.sv cal_update_ctrl.sv cal_update_ctrl_formal.sv
full: read_slang --top cal_update_ctrl cal_pkg.sv cal_search_pkg.sv cal_search_hash.sv cal_update_reloc.sv cal_update_ctrl.sv cal_update_ctrl_formal.sv
hierarchy -top cal_update_ctrl
setundef -undriven -anyconst
cut: blackbox cal_update_reloc
cut: cutpoint -blackbox
prep -top cal_update_ctrl

[files]
rtl/cal_pkg.sv
rtl/cal_search_pkg.sv
rtl/cal_search_hash.sv
rtl/cal_update_reloc.sv
rtl/cal_update_ctrl.sv
dv/formal/cal_update_ctrl_formal.sv
