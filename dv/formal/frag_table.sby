[tasks]
sets2
bounded

[options]
sets2: mode prove
bounded: mode bmc
bounded: depth 9

[engines]
sets2: abc pdr
bounded: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G Sets=2 --top cal_frag_table cal_pkg.sv cal_frag_pkg.sv cal_regfile.sv cal_frag_ranges.sv cal_frag_banks.sv cal_frag_view.sv cal_frag_park_bank.sv cal_frag_park.sv cal_frag_decide.sv cal_frag_table.sv cal_frag_table_formal.sv
prep -top cal_frag_table

[files]
rtl/cal_pkg.sv
rtl/cal_frag_pkg.sv
rtl/cal_regfile.sv
rtl/cal_frag_ranges.sv
rtl/cal_frag_banks.sv
rtl/cal_frag_view.sv
rtl/cal_frag_park_bank.sv
rtl/cal_frag_park.sv
rtl/cal_frag_decide.sv
rtl/cal_frag_table.sv
dv/formal/cal_frag_table_formal.sv
