--top-module tb_fce
+incdir+dv/model
+incdir+dv/tb
-f rtl/cal_fce.f
dv/sva/cal_cover_count_pkg.sv
dv/model/cal_model_pkg.sv
dv/tb/cal_frame_pkg.sv
dv/tb/traffic/cal_traffic_pkg.sv
dv/bfm/cal_hdr_driver.sv
dv/bfm/cal_res_sink.sv
dv/bfm/cal_apb_master.sv
dv/sva/cal_fce_sva.sv
dv/sva/cal_fce_frag_sva.sv
dv/sva/cal_sram_sp_checker.sv
dv/sva/cal_regfile_checker.sv
dv/sva/cal_ram_bind.sv
dv/sva/cal_parser_sva.sv
dv/sva/cal_hash_sva.sv
dv/sva/cal_regs_sva.sv
dv/sva/cal_regs_apb_sva.sv
dv/sva/cal_cache_ways_sva.sv
dv/sva/cal_cache_state_sva.sv
dv/sva/cal_cache_state_ref_sva.sv
dv/sva/cal_cache_scrub_sva.sv
dv/sva/cal_cache_maint_sva.sv
dv/sva/cal_flow_cache_sva.sv
dv/sva/cal_result_arb_sva.sv
dv/sva/cal_result_arb_count_sva.sv
dv/sva/cal_miss_tracker_sva.sv
dv/sva/cal_miss_tracker_order_sva.sv
dv/sva/cal_tracker_pool_sva.sv
dv/sva/cal_tracker_arbiter_sva.sv
dv/sva/cal_rule_search_sva.sv
dv/sva/cal_search_groups_sva.sv
dv/sva/cal_search_match_sva.sv
dv/sva/cal_search_probe_sva.sv
dv/sva/cal_update_ctrl_sva.sv
dv/sva/cal_update_store_sva.sv
dv/sva/cal_update_ctrl_progress_sva.sv
dv/sva/cal_frag_table_sva.sv
dv/sva/cal_frag_owner_sva.sv
dv/sva/cal_frag_park_sva.sv
dv/tb/tb_fce.sv
