--top-module tb_search
rtl/cal_pkg.sv
rtl/cal_search_pkg.sv
rtl/cal_sram_sp.sv
rtl/cal_regfile.sv
rtl/cal_search_hash.sv
rtl/cal_search_groups.sv
rtl/cal_search_match.sv
rtl/cal_search_probe.sv
rtl/cal_rule_search.sv
rtl/cal_update_reloc.sv
rtl/cal_update_ctrl.sv
dv/sva/cal_sram_sp_checker.sv
dv/sva/cal_regfile_checker.sv
dv/sva/cal_ram_bind.sv
dv/sva/cal_search_groups_sva.sv
dv/sva/cal_search_match_sva.sv
dv/sva/cal_search_probe_sva.sv
dv/sva/cal_rule_search_sva.sv
dv/sva/cal_update_ctrl_sva.sv
dv/sva/cal_update_store_sva.sv
dv/sva/cal_update_ctrl_progress_sva.sv
dv/unit/search/tb_search.sv
