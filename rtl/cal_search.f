rtl/cal_search_pkg.sv
rtl/cal_search_hash.sv
rtl/cal_search_groups.sv
rtl/cal_search_match.sv
rtl/cal_search_probe.sv
rtl/cal_rule_search.sv
rtl/cal_update_reloc.sv
rtl/cal_update_ctrl.sv
