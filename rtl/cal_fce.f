rtl/cal_pkg.sv
rtl/cal_parser_pkg.sv
rtl/cal_cache_pkg.sv
rtl/cal_search_pkg.sv
rtl/cal_tracker_pkg.sv
rtl/cal_frag_pkg.sv
rtl/cal_parser_l2.sv
rtl/cal_parser_ip.sv
rtl/cal_parser_hop.sv
rtl/cal_parser_transport.sv
rtl/cal_parser_l3.sv
rtl/cal_parser_chain.sv
rtl/cal_parser_walk.sv
rtl/cal_parser_l4.sv
rtl/cal_parser_fields.sv
rtl/cal_parser_build.sv
rtl/cal_parser_tail.sv
rtl/cal_parser.sv
rtl/cal_hash_toeplitz.sv
rtl/cal_hash.sv
rtl/cal_regs.sv
rtl/cal_cache_ways.sv
rtl/cal_cache_state_bank.sv
rtl/cal_cache_state.sv
rtl/cal_cache_maint.sv
rtl/cal_cache_view.sv
rtl/cal_cache_scrub.sv
rtl/cal_flow_cache.sv
rtl/cal_result_arb.sv
rtl/cal_search_hash.sv
rtl/cal_search_groups.sv
rtl/cal_search_match.sv
rtl/cal_search_probe.sv
rtl/cal_rule_search.sv
rtl/cal_update_reloc.sv
rtl/cal_update_ctrl.sv
rtl/cal_tracker_pick.sv
rtl/cal_tracker_arbiter.sv
rtl/cal_tracker_pool.sv
rtl/cal_miss_tracker.sv
rtl/cal_frag_ranges.sv
rtl/cal_frag_banks.sv
rtl/cal_frag_view.sv
rtl/cal_frag_park_bank.sv
rtl/cal_frag_park.sv
rtl/cal_frag_decide.sv
rtl/cal_frag_table.sv
rtl/cal_sram_sp.sv
rtl/cal_regfile.sv
rtl/cal_rst_sync.sv
rtl/cal_fce.sv
