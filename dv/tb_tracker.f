--top-module tb_tracker
rtl/cal_pkg.sv
rtl/cal_sram_sp.sv
-f rtl/cal_cache.f
-f rtl/cal_tracker.f
dv/sva/cal_sram_sp_checker.sv
dv/sva/cal_regfile_checker.sv
dv/sva/cal_ram_bind.sv
dv/sva/cal_cache_ways_sva.sv
dv/sva/cal_cache_state_sva.sv
dv/sva/cal_cache_state_ref_sva.sv
dv/sva/cal_cache_scrub_sva.sv
dv/sva/cal_flow_cache_sva.sv
dv/sva/cal_result_arb_sva.sv
dv/sva/cal_result_arb_count_sva.sv
dv/sva/cal_miss_tracker_sva.sv
dv/sva/cal_miss_tracker_order_sva.sv
dv/sva/cal_tracker_pool_sva.sv
dv/sva/cal_tracker_arbiter_sva.sv
dv/unit/tracker/tb_tracker.sv
