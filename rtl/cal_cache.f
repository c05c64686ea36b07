rtl/cal_cache_pkg.sv
rtl/cal_cache_ways.sv
rtl/cal_cache_state_bank.sv
rtl/cal_cache_state.sv
rtl/cal_cache_maint.sv
rtl/cal_cache_view.sv
rtl/cal_cache_scrub.sv
rtl/cal_flow_cache.sv
rtl/cal_result_arb.sv
