rtl/cal_pkg.sv
dv/gls/cal_gls_sram.sv
dv/gls/cal_gls_regfile.sv
dv/gls/cal_gls_macros.sv
dv/gls/tb_gls_reset.sv
