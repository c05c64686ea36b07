--top-module tb_frag
rtl/cal_pkg.sv
rtl/cal_sram_sp.sv
rtl/cal_regfile.sv
-f rtl/cal_frag.f
dv/sva/cal_cover_count_pkg.sv
dv/sva/cal_sram_sp_checker.sv
dv/sva/cal_regfile_checker.sv
dv/sva/cal_ram_bind.sv
dv/sva/cal_frag_table_sva.sv
dv/sva/cal_frag_owner_sva.sv
dv/sva/cal_frag_park_sva.sv
dv/unit/frag/tb_frag.sv
