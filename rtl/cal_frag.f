rtl/cal_frag_pkg.sv
rtl/cal_frag_ranges.sv
rtl/cal_frag_banks.sv
rtl/cal_frag_view.sv
rtl/cal_frag_park_bank.sv
rtl/cal_frag_park.sv
rtl/cal_frag_decide.sv
rtl/cal_frag_table.sv
