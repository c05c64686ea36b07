// Top level of the receive flow classification engine.
module cal_fce
  import cal_pkg::*;
  import cal_search_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,

  // HEADER IN
  input  logic                       hdr_valid,
  output logic                       hdr_ready,
  input  logic [HDR_WIDTH-1:0]       hdr_data,
  input  logic [HANDLE_WIDTH-1:0]    hdr_handle,
  input  logic [FRAME_LEN_WIDTH-1:0] hdr_frame_len,
  input  logic [PORT_WIDTH-1:0]      hdr_port,
  input  logic                       hdr_mac_error,

  // RESULT OUT
  output logic                       res_valid,
  input  logic                       res_ready,
  output logic [HANDLE_WIDTH-1:0]    res_handle,
  output logic [ACTION_WIDTH-1:0]    res_action,
  output logic [QUEUE_WIDTH-1:0]     res_rss_queue,
  output logic [EXC_WIDTH-1:0]       res_exception,

  // APB4
  input  logic                       psel,
  input  logic                       penable,
  input  logic                       pwrite,
  input  logic [APB_ADDR_WIDTH-1:0]  paddr,
  input  logic [APB_DATA_WIDTH-1:0]  pwdata,
  input  logic [3:0]                 pstrb,
  input  logic [2:0]                 pprot,
  output logic                       pready,
  output logic [APB_DATA_WIDTH-1:0]  prdata,
  output logic                       pslverr
);

  // RESET
  logic rst_sync_n;

  cal_rst_sync u_rst_sync (
    .clk      (clk),
    .rst_in_n (rst_n),
    .rst_out_n(rst_sync_n)
  );

  // CONFIGURATION AND STATUS
  cal_cfg_t                      cfg;
  cal_rule_cmd_t                 regs_update_cmd;
  logic                          regs_update_cmd_valid;
  logic                          update_regs_done;
  cal_status_e                   update_regs_status;
  logic                          update_busy;
  logic                          update_epoch;
  logic [31:0]                   update_cycles;
  logic                          regs_hash_write;
  logic [APB_DATA_WIDTH-1:0]     hash_regs_rdata;
  logic                          hash_regs_error;
  logic                          hash_regs_needs_empty;
  logic                          hash_rss_shadow_free;
  logic                          hash_rss_bank;
  logic                          hash_cache_flush;
  logic                          search_init_done;
  logic                          engine_empty;
  cal_events_t                   events;

  // PIPELINE
  logic                          pipe_hold;
  logic                          hdr_accept;
  logic [7:0]                    parser_valid_stages;
  logic [7:0]                    parser_epoch_stages;
  logic                          parser_valid_s7;
  cal_parse_t                    parser_result_s7;
  cal_sideband_t                 parser_sideband_s7;
  logic [CACHE_SET_WIDTH-1:0]    hash_cache_set_s7;
  logic [FRAG_SET_WIDTH-1:0]     hash_frag_set_s7;
  logic [QUEUE_WIDTH-1:0]        hash_queue_s9;

  // CACHE AND MISS TRACKER
  logic                          cache_tracker_alloc_valid_d;
  logic [MISS_ID_WIDTH-1:0]      cache_tracker_alloc_entry_d;
  logic [CACHE_SET_WIDTH-1:0]    cache_tracker_alloc_set_d;
  logic [CACHE_WAY_WIDTH-1:0]    cache_tracker_alloc_way_d;
  logic                          cache_tracker_alloc_epoch_d;
  logic                          cache_tracker_merge_valid_d;
  logic [MISS_ID_WIDTH-1:0]      cache_tracker_merge_entry_d;
  logic [HANDLE_WIDTH-1:0]       cache_tracker_handle_d;
  logic [QUEUE_WIDTH-1:0]        cache_tracker_queue_d;
  logic                          cache_tracker_tag_valid_d;
  cal_frag_tag_t                 cache_tracker_tag_d;
  logic                          tracker_cache_entry_avail;
  logic [MISS_ID_WIDTH-1:0]      tracker_cache_free_entry;
  logic [POOL_ID_WIDTH:0]        tracker_cache_pool_free;
  logic [MISS_ENTRIES-1:0]       tracker_cache_entry_drained;
  cal_rule_ref_t [MISS_ENTRIES-1:0] tracker_cache_entry_result;
  logic                          tracker_cache_fill_valid;
  logic [MISS_ID_WIDTH-1:0]      tracker_cache_fill_entry;
  logic [CACHE_SET_WIDTH-1:0]    tracker_cache_fill_set;
  logic [CACHE_WAY_WIDTH-1:0]    tracker_cache_fill_way;
  cal_rule_ref_t                 tracker_cache_fill_result;
  logic                          cache_tracker_fill_ready;
  logic                          cache_tracker_free_valid;
  logic [MISS_ID_WIDTH-1:0]      cache_tracker_free_entry;
  logic                          tracker_empty;
  logic [7:0]                    cache_tracker_alloc_seq_d;
  logic [7:0]                    arb_tracker_pipe_done;
  logic [MISS_ENTRIES-1:0]       tracker_cache_entry_epoch;
  logic                          tracker_cache_fill_taken_over;
  logic [1:0]                    tracker_update_epoch_busy;
  logic                          cache_tracker_alloc_pred_valid_d;
  logic [MISS_ID_WIDTH-1:0]      cache_tracker_alloc_pred_d;

  // PENDING RULE AND SCRUB
  logic                          update_cache_pending_valid;
  logic                          update_cache_pending_insert;
  cal_key_t                      update_cache_pending_value;
  cal_key_t                      update_cache_pending_mask;
  logic [RULE_INDEX_WIDTH-1:0]   update_cache_pending_index;
  logic                          update_cache_scrub_start;
  logic                          cache_update_scrub_done;

  // RULE SEARCH
  logic                          cache_search_req_valid_d;
  logic [MISS_ID_WIDTH-1:0]      cache_search_req_entry_d;
  cal_key_t                      cache_search_req_key_d;
  logic                          cache_search_req_epoch_d;
  logic                          cache_search_act_read_d;
  logic [RULE_INDEX_WIDTH-1:0]   cache_search_act_index_d;
  logic                          search_cache_act_starve;
  logic                          search_tracker_resp_valid;
  logic [MISS_ID_WIDTH-1:0]      search_tracker_resp_entry;
  cal_rule_ref_t                 search_tracker_resp_result;
  logic [ACTION_WIDTH-1:0]       search_tracker_resp_action;
  logic [ACTION_WIDTH-1:0]       search_arb_act_data;
  logic                          search_idle;

  // UPDATE CONTROLLER TO RULE SEARCH
  logic                                          update_search_patch_valid;
  logic                                          update_search_patch_insert;
  cal_store_slot_t                               update_search_patch_slot;
  logic                                          update_search_hold;
  logic                                          update_search_generation;
  logic                                          update_search_mask_read;
  logic           [GROUP_WIDTH-1:0]              update_search_mask_read_group;
  logic                                          update_search_mask_write;
  logic           [GROUP_WIDTH-1:0]              update_search_mask_write_group;
  cal_key_t                                      update_search_mask_write_data;
  logic           [STORE_BANKS-1:0]              update_search_bank_enable;
  logic           [STORE_BANKS-1:0]              update_search_bank_write;
  logic           [STORE_BANKS-1:0][STORE_ROW_WIDTH-1:0] update_search_bank_row;
  cal_store_row_t [STORE_BANKS-1:0]              update_search_bank_wdata;
  logic                                          update_search_act_valid;
  logic                                          update_search_act_write;
  logic           [RULE_INDEX_WIDTH-1:0]         update_search_act_index;
  cal_act_entry_t                                update_search_act_wdata;
  logic                                          update_search_group_valid;
  logic                                          update_search_group_insert;
  logic           [GROUP_WIDTH-1:0]              update_search_group_id;
  logic           [PRIORITY_WIDTH-1:0]           update_search_group_priority;
  cal_key_t                                      search_update_mask_rdata;
  cal_store_row_t [STORE_BANKS-1:0]              search_update_bank_rdata;
  logic                                          search_update_act_grant;
  cal_act_entry_t                                search_update_act_rdata;
  logic           [NUM_GROUPS-1:0]               search_update_group_nonempty;
  logic                                          search_update_group_busy;
  logic           [1:0]                          search_update_epoch_busy;
  logic           [1:0]                          search_update_generation_busy;


  // RESULT PATH
  logic                          cache_arb_valid_s10;
  cal_result_t                   cache_arb_result_s10;
  logic                          cache_arb_use_act_ram_s10;
  logic                          arb_cache_full;
  logic                          cache_arb_tag_valid_s10;
  cal_frag_tag_t                 cache_arb_tag_s10;
  logic                          tracker_arb_valid;
  cal_result_t                   tracker_arb_result;
  logic                          tracker_arb_tag_valid;
  cal_frag_tag_t                 tracker_arb_tag;
  logic                          arb_tracker_ready;
  cal_result_t                   res_result;
  logic                          arb_empty;
  logic [2:0]                    cache_valid_stages;
  logic [2:0]                    cache_epoch_stages;
  logic                          cache_empty;

  // FRAGMENT TABLE
  logic                          cache_frag_pop_d;
  logic                          frag_cache_bypass_d;
  logic                          frag_cache_tag_valid_d;
  cal_frag_tag_t                 frag_cache_tag_d;
  logic                          frag_cache_hold_req;
  logic                          frag_arb_valid_s10;
  cal_result_t                   frag_arb_result_s10;
  logic                          frag_arb_release_valid;
  cal_result_t                   frag_arb_release_result;
  logic                          arb_frag_release_ready;
  logic                          arb_frag_wb_valid;
  cal_frag_tag_t                 arb_frag_wb_tag;
  cal_frag_result_t              arb_frag_wb_result;
  logic                          frag_arb_wb_ready;
  logic [2:0]                    frag_valid_stages;
  logic                          frag_empty;

  // EVENTS
  logic                          cache_event_hit;
  logic                          cache_event_merge;
  logic                          cache_event_miss;
  logic                          cache_event_fill;
  logic                          cache_event_evict;
  // Input stall cycles are counted at the header port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          cache_event_stall;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          arb_event_result;
  logic                          arb_event_exception;
  logic                          search_event_search;
  logic                          search_event_probe;

  // HEADER ACCEPT
  assign hdr_ready  = rst_sync_n & search_init_done & cfg.enable & ~pipe_hold;
  assign hdr_accept = hdr_valid & hdr_ready;

  assign engine_empty = (parser_valid_stages == '0) & (cache_valid_stages == '0)
      & (frag_valid_stages == '0) & tracker_empty & arb_empty & cache_empty & frag_empty
      & search_idle;

  // PARSER
  cal_parser u_parser (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .pipe_hold          (pipe_hold),
    .hdr_accept         (hdr_accept),
    .hdr_data           (hdr_data),
    .hdr_handle         (hdr_handle),
    .hdr_frame_len      (hdr_frame_len),
    .hdr_port           (hdr_port),
    .hdr_mac_error      (hdr_mac_error),
    .cfg                (cfg),
    .hash_rss_bank      (hash_rss_bank),
    .update_epoch       (update_epoch),
    .parser_valid_stages(parser_valid_stages),
    .parser_epoch_stages(parser_epoch_stages),
    .parser_valid_s7    (parser_valid_s7),
    .parser_result_s7   (parser_result_s7),
    .parser_sideband_s7 (parser_sideband_s7)
  );

  // HASH AND RSS
  cal_hash u_hash (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .pipe_hold            (pipe_hold),
    .hdr_accept           (hdr_accept),
    .hash_rss_bank        (hash_rss_bank),
    .parser_valid_s7      (parser_valid_s7),
    .parser_result_s7     (parser_result_s7),
    .parser_sideband_s7   (parser_sideband_s7),
    .hash_cache_set_s7    (hash_cache_set_s7),
    .hash_frag_set_s7     (hash_frag_set_s7),
    .hash_queue_s9        (hash_queue_s9),
    .psel                 (psel),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .regs_hash_write      (regs_hash_write),
    .hash_regs_rdata      (hash_regs_rdata),
    .hash_regs_error      (hash_regs_error),
    .hash_regs_needs_empty(hash_regs_needs_empty),
    .cfg_enable           (cfg.enable),
    .engine_empty         (engine_empty),
    .hash_rss_shadow_free (hash_rss_shadow_free),
    .hash_cache_flush     (hash_cache_flush)
  );

  // FLOW CACHE
  cal_flow_cache u_flow_cache (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .pipe_hold                  (pipe_hold),
    .cfg                        (cfg),
    .parser_valid_s7            (parser_valid_s7),
    .parser_result_s7           (parser_result_s7),
    .parser_sideband_s7         (parser_sideband_s7),
    .hash_cache_set_s7          (hash_cache_set_s7),
    .hash_queue_s9              (hash_queue_s9),
    .hash_cache_flush           (hash_cache_flush),
    .cache_frag_pop_d           (cache_frag_pop_d),
    .frag_cache_bypass_d        (frag_cache_bypass_d),
    .frag_cache_tag_valid_d     (frag_cache_tag_valid_d),
    .frag_cache_tag_d           (frag_cache_tag_d),
    .frag_cache_hold_req        (frag_cache_hold_req),
    .update_epoch               (update_epoch),
    .update_cache_pending_valid (update_cache_pending_valid),
    .update_cache_pending_insert(update_cache_pending_insert),
    .update_cache_pending_value (update_cache_pending_value),
    .update_cache_pending_mask  (update_cache_pending_mask),
    .update_cache_pending_index (update_cache_pending_index),
    .update_cache_scrub_start   (update_cache_scrub_start),
    .cache_update_scrub_done    (cache_update_scrub_done),
    .cache_tracker_alloc_valid_d(cache_tracker_alloc_valid_d),
    .cache_tracker_alloc_entry_d(cache_tracker_alloc_entry_d),
    .cache_tracker_alloc_set_d  (cache_tracker_alloc_set_d),
    .cache_tracker_alloc_way_d  (cache_tracker_alloc_way_d),
    .cache_tracker_alloc_epoch_d(cache_tracker_alloc_epoch_d),
    .cache_tracker_alloc_seq_d  (cache_tracker_alloc_seq_d),
    .cache_tracker_alloc_pred_valid_d(cache_tracker_alloc_pred_valid_d),
    .cache_tracker_alloc_pred_d (cache_tracker_alloc_pred_d),
    .cache_tracker_merge_valid_d(cache_tracker_merge_valid_d),
    .cache_tracker_merge_entry_d(cache_tracker_merge_entry_d),
    .cache_tracker_handle_d     (cache_tracker_handle_d),
    .cache_tracker_queue_d      (cache_tracker_queue_d),
    .cache_tracker_tag_valid_d  (cache_tracker_tag_valid_d),
    .cache_tracker_tag_d        (cache_tracker_tag_d),
    .tracker_cache_entry_avail  (tracker_cache_entry_avail),
    .tracker_cache_free_entry   (tracker_cache_free_entry),
    .tracker_cache_pool_free    (tracker_cache_pool_free),
    .tracker_cache_entry_drained(tracker_cache_entry_drained),
    .tracker_cache_entry_result (tracker_cache_entry_result),
    .tracker_cache_entry_epoch  (tracker_cache_entry_epoch),
    .tracker_cache_fill_valid   (tracker_cache_fill_valid),
    .tracker_cache_fill_entry   (tracker_cache_fill_entry),
    .tracker_cache_fill_set     (tracker_cache_fill_set),
    .tracker_cache_fill_way     (tracker_cache_fill_way),
    .tracker_cache_fill_result  (tracker_cache_fill_result),
    .tracker_cache_fill_taken_over(tracker_cache_fill_taken_over),
    .cache_tracker_fill_ready   (cache_tracker_fill_ready),
    .cache_tracker_free_valid   (cache_tracker_free_valid),
    .cache_tracker_free_entry   (cache_tracker_free_entry),
    .cache_search_req_valid_d   (cache_search_req_valid_d),
    .cache_search_req_entry_d   (cache_search_req_entry_d),
    .cache_search_req_key_d     (cache_search_req_key_d),
    .cache_search_req_epoch_d   (cache_search_req_epoch_d),
    .cache_search_act_read_d    (cache_search_act_read_d),
    .cache_search_act_index_d   (cache_search_act_index_d),
    .search_cache_act_starve    (search_cache_act_starve),
    .cache_arb_valid_s10        (cache_arb_valid_s10),
    .cache_arb_result_s10       (cache_arb_result_s10),
    .cache_arb_use_act_ram_s10  (cache_arb_use_act_ram_s10),
    .cache_arb_tag_valid_s10    (cache_arb_tag_valid_s10),
    .cache_arb_tag_s10          (cache_arb_tag_s10),
    .arb_cache_full             (arb_cache_full),
    .cache_valid_stages         (cache_valid_stages),
    .cache_epoch_stages         (cache_epoch_stages),
    .cache_empty                (cache_empty),
    .cache_event_hit            (cache_event_hit),
    .cache_event_merge          (cache_event_merge),
    .cache_event_miss           (cache_event_miss),
    .cache_event_fill           (cache_event_fill),
    .cache_event_evict          (cache_event_evict),
    .cache_event_stall          (cache_event_stall)
  );

  // MISS TRACKER
  cal_miss_tracker u_miss_tracker (
    .clk                        (clk),
    .rst_n                      (rst_sync_n),
    .cfg                        (cfg),
    .cache_tracker_alloc_valid_d(cache_tracker_alloc_valid_d),
    .cache_tracker_alloc_entry_d(cache_tracker_alloc_entry_d),
    .cache_tracker_alloc_set_d  (cache_tracker_alloc_set_d),
    .cache_tracker_alloc_way_d  (cache_tracker_alloc_way_d),
    .cache_tracker_alloc_epoch_d(cache_tracker_alloc_epoch_d),
    .cache_tracker_alloc_seq_d  (cache_tracker_alloc_seq_d),
    .cache_tracker_alloc_pred_valid_d(cache_tracker_alloc_pred_valid_d),
    .cache_tracker_alloc_pred_d (cache_tracker_alloc_pred_d),
    .cache_tracker_merge_valid_d(cache_tracker_merge_valid_d),
    .cache_tracker_merge_entry_d(cache_tracker_merge_entry_d),
    .cache_tracker_handle_d     (cache_tracker_handle_d),
    .cache_tracker_queue_d      (cache_tracker_queue_d),
    .cache_tracker_tag_valid_d  (cache_tracker_tag_valid_d),
    .cache_tracker_tag_d        (cache_tracker_tag_d),
    .tracker_cache_entry_avail  (tracker_cache_entry_avail),
    .tracker_cache_free_entry   (tracker_cache_free_entry),
    .tracker_cache_pool_free    (tracker_cache_pool_free),
    .tracker_cache_entry_drained(tracker_cache_entry_drained),
    .tracker_cache_entry_result (tracker_cache_entry_result),
    .tracker_cache_entry_epoch  (tracker_cache_entry_epoch),
    .tracker_cache_fill_valid   (tracker_cache_fill_valid),
    .tracker_cache_fill_entry   (tracker_cache_fill_entry),
    .tracker_cache_fill_set     (tracker_cache_fill_set),
    .tracker_cache_fill_way     (tracker_cache_fill_way),
    .tracker_cache_fill_result  (tracker_cache_fill_result),
    .tracker_cache_fill_taken_over(tracker_cache_fill_taken_over),
    .cache_tracker_fill_ready   (cache_tracker_fill_ready),
    .cache_tracker_free_valid   (cache_tracker_free_valid),
    .cache_tracker_free_entry   (cache_tracker_free_entry),
    .search_tracker_resp_valid  (search_tracker_resp_valid),
    .search_tracker_resp_entry  (search_tracker_resp_entry),
    .search_tracker_resp_result (search_tracker_resp_result),
    .search_tracker_resp_action (search_tracker_resp_action),
    .tracker_arb_valid          (tracker_arb_valid),
    .tracker_arb_result         (tracker_arb_result),
    .tracker_arb_tag_valid      (tracker_arb_tag_valid),
    .tracker_arb_tag            (tracker_arb_tag),
    .arb_tracker_ready          (arb_tracker_ready),
    .arb_tracker_pipe_done      (arb_tracker_pipe_done),
    .tracker_empty              (tracker_empty),
    .tracker_update_epoch_busy  (tracker_update_epoch_busy)
  );

  // RULE SEARCH AND UPDATE CONTROLLER
  cal_rule_search u_rule_search (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .cache_search_req_valid_d     (cache_search_req_valid_d),
    .cache_search_req_entry_d     (cache_search_req_entry_d),
    .cache_search_req_key_d       (cache_search_req_key_d),
    .cache_search_req_epoch_d     (cache_search_req_epoch_d),
    .search_tracker_resp_valid    (search_tracker_resp_valid),
    .search_tracker_resp_entry    (search_tracker_resp_entry),
    .search_tracker_resp_result   (search_tracker_resp_result),
    .search_tracker_resp_action   (search_tracker_resp_action),
    .cache_search_act_read_d      (cache_search_act_read_d),
    .cache_search_act_index_d     (cache_search_act_index_d),
    .search_arb_act_data          (search_arb_act_data),
    .search_cache_act_starve      (search_cache_act_starve),
    .search_init_done             (search_init_done),
    .search_idle                  (search_idle),
    .search_event_search          (search_event_search),
    .search_event_probe           (search_event_probe),
    .update_epoch                 (update_epoch),
    .update_search_patch_valid    (update_search_patch_valid),
    .update_search_patch_insert   (update_search_patch_insert),
    .update_search_patch_slot     (update_search_patch_slot),
    .update_search_hold           (update_search_hold),
    .update_search_generation     (update_search_generation),
    .update_search_mask_read      (update_search_mask_read),
    .update_search_mask_read_group(update_search_mask_read_group),
    .update_search_mask_write     (update_search_mask_write),
    .update_search_mask_write_group(update_search_mask_write_group),
    .update_search_mask_write_data(update_search_mask_write_data),
    .update_search_bank_enable    (update_search_bank_enable),
    .update_search_bank_write     (update_search_bank_write),
    .update_search_bank_row       (update_search_bank_row),
    .update_search_bank_wdata     (update_search_bank_wdata),
    .update_search_act_valid      (update_search_act_valid),
    .update_search_act_write      (update_search_act_write),
    .update_search_act_index      (update_search_act_index),
    .update_search_act_wdata      (update_search_act_wdata),
    .update_search_group_valid    (update_search_group_valid),
    .update_search_group_insert   (update_search_group_insert),
    .update_search_group_id       (update_search_group_id),
    .update_search_group_priority (update_search_group_priority),
    .search_update_mask_rdata     (search_update_mask_rdata),
    .search_update_bank_rdata     (search_update_bank_rdata),
    .search_update_act_grant      (search_update_act_grant),
    .search_update_act_rdata      (search_update_act_rdata),
    .search_update_group_nonempty (search_update_group_nonempty),
    .search_update_group_busy     (search_update_group_busy),
    .search_update_epoch_busy     (search_update_epoch_busy),
    .search_update_generation_busy(search_update_generation_busy)
  );

  cal_update_ctrl u_update_ctrl (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .regs_update_cmd              (regs_update_cmd),
    .regs_update_cmd_valid        (regs_update_cmd_valid),
    .update_regs_done             (update_regs_done),
    .update_regs_status           (update_regs_status),
    .update_busy                  (update_busy),
    .update_epoch                 (update_epoch),
    .update_cycles                (update_cycles),
    .parser_valid_stages          (parser_valid_stages),
    .parser_epoch_stages          (parser_epoch_stages),
    .cache_valid_stages           (cache_valid_stages),
    .cache_epoch_stages           (cache_epoch_stages),
    .update_cache_pending_valid   (update_cache_pending_valid),
    .update_cache_pending_insert  (update_cache_pending_insert),
    .update_cache_pending_value   (update_cache_pending_value),
    .update_cache_pending_mask    (update_cache_pending_mask),
    .update_cache_pending_index   (update_cache_pending_index),
    .update_cache_scrub_start     (update_cache_scrub_start),
    .cache_update_scrub_done      (cache_update_scrub_done),
    .tracker_update_epoch_busy    (tracker_update_epoch_busy),
    .search_init_done             (search_init_done),
    .update_search_patch_valid    (update_search_patch_valid),
    .update_search_patch_insert   (update_search_patch_insert),
    .update_search_patch_slot     (update_search_patch_slot),
    .update_search_hold           (update_search_hold),
    .update_search_generation     (update_search_generation),
    .update_search_mask_read      (update_search_mask_read),
    .update_search_mask_read_group(update_search_mask_read_group),
    .update_search_mask_write     (update_search_mask_write),
    .update_search_mask_write_group(update_search_mask_write_group),
    .update_search_mask_write_data(update_search_mask_write_data),
    .update_search_bank_enable    (update_search_bank_enable),
    .update_search_bank_write     (update_search_bank_write),
    .update_search_bank_row       (update_search_bank_row),
    .update_search_bank_wdata     (update_search_bank_wdata),
    .update_search_act_valid      (update_search_act_valid),
    .update_search_act_write      (update_search_act_write),
    .update_search_act_index      (update_search_act_index),
    .update_search_act_wdata      (update_search_act_wdata),
    .update_search_group_valid    (update_search_group_valid),
    .update_search_group_insert   (update_search_group_insert),
    .update_search_group_id       (update_search_group_id),
    .update_search_group_priority (update_search_group_priority),
    .search_update_mask_rdata     (search_update_mask_rdata),
    .search_update_bank_rdata     (search_update_bank_rdata),
    .search_update_act_grant      (search_update_act_grant),
    .search_update_act_rdata      (search_update_act_rdata),
    .search_update_group_nonempty (search_update_group_nonempty),
    .search_update_group_busy     (search_update_group_busy),
    .search_update_epoch_busy     (search_update_epoch_busy),
    .search_update_generation_busy(search_update_generation_busy)
  );

  // FRAGMENT TABLE
  cal_frag_table u_frag_table (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .cfg                    (cfg),
    .pipe_hold              (pipe_hold),
    .parser_valid_s7        (parser_valid_s7),
    .parser_result_s7       (parser_result_s7),
    .parser_sideband_s7     (parser_sideband_s7),
    .hash_frag_set_s7       (hash_frag_set_s7),
    .hash_cache_flush       (hash_cache_flush),
    .cache_frag_pop_d       (cache_frag_pop_d),
    .frag_cache_bypass_d    (frag_cache_bypass_d),
    .frag_cache_tag_valid_d (frag_cache_tag_valid_d),
    .frag_cache_tag_d       (frag_cache_tag_d),
    .frag_cache_hold_req    (frag_cache_hold_req),
    .frag_arb_valid_s10     (frag_arb_valid_s10),
    .frag_arb_result_s10    (frag_arb_result_s10),
    .frag_arb_release_valid (frag_arb_release_valid),
    .frag_arb_release_result(frag_arb_release_result),
    .arb_frag_release_ready (arb_frag_release_ready),
    .arb_frag_wb_valid      (arb_frag_wb_valid),
    .arb_frag_wb_tag        (arb_frag_wb_tag),
    .arb_frag_wb_result     (arb_frag_wb_result),
    .frag_arb_wb_ready      (frag_arb_wb_ready),
    .frag_valid_stages      (frag_valid_stages),
    .frag_empty             (frag_empty)
  );

  // RESULT ARBITER
  cal_result_arb u_result_arb (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .cache_arb_valid_s10      (cache_arb_valid_s10),
    .cache_arb_result_s10     (cache_arb_result_s10),
    .cache_arb_use_act_ram_s10(cache_arb_use_act_ram_s10),
    .cache_arb_tag_valid_s10  (cache_arb_tag_valid_s10),
    .cache_arb_tag_s10        (cache_arb_tag_s10),
    .search_arb_act_data      (search_arb_act_data),
    .frag_arb_valid_s10       (frag_arb_valid_s10),
    .frag_arb_result_s10      (frag_arb_result_s10),
    .arb_cache_full           (arb_cache_full),
    .tracker_arb_valid        (tracker_arb_valid),
    .tracker_arb_result       (tracker_arb_result),
    .tracker_arb_tag_valid    (tracker_arb_tag_valid),
    .tracker_arb_tag          (tracker_arb_tag),
    .arb_tracker_ready        (arb_tracker_ready),
    .arb_tracker_pipe_done    (arb_tracker_pipe_done),
    .frag_arb_release_valid   (frag_arb_release_valid),
    .frag_arb_release_result  (frag_arb_release_result),
    .arb_frag_release_ready   (arb_frag_release_ready),
    .arb_frag_wb_valid        (arb_frag_wb_valid),
    .arb_frag_wb_tag          (arb_frag_wb_tag),
    .arb_frag_wb_result       (arb_frag_wb_result),
    .frag_arb_wb_ready        (frag_arb_wb_ready),
    .res_valid                (res_valid),
    .res_ready                (res_ready),
    .res_result               (res_result),
    .arb_empty                (arb_empty),
    .arb_event_result         (arb_event_result),
    .arb_event_exception      (arb_event_exception)
  );

  assign res_handle    = res_result.handle;
  assign res_action    = res_result.action;
  assign res_rss_queue = res_result.queue;
  assign res_exception = res_result.exception;

  // REGISTERS AND COUNTERS
  always_comb begin
    events              = '0;
    events.header       = hdr_accept;
    events.result       = arb_event_result;
    events.hit          = cache_event_hit;
    events.merge        = cache_event_merge;
    events.miss         = cache_event_miss;
    events.fill         = cache_event_fill;
    events.evict        = cache_event_evict;
    events.exception    = arb_event_exception;
    events.frag_timeout = arb_event_result && (res_result.exception == EXC_FRAG_TIMEOUT);
    events.search       = search_event_search;
    events.probe        = search_event_probe;
    events.stall        = hdr_valid & ~hdr_ready;
  end

  cal_regs u_regs (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .pprot                (pprot),
    .pready               (pready),
    .prdata               (prdata),
    .pslverr              (pslverr),
    .cfg                  (cfg),
    .regs_update_cmd      (regs_update_cmd),
    .regs_update_cmd_valid(regs_update_cmd_valid),
    .update_regs_done     (update_regs_done),
    .update_regs_status   (update_regs_status),
    .update_busy          (update_busy),
    .update_cycles        (update_cycles),
    .regs_hash_write      (regs_hash_write),
    .hash_regs_rdata      (hash_regs_rdata),
    .hash_regs_error      (hash_regs_error),
    .hash_regs_needs_empty(hash_regs_needs_empty),
    .hash_rss_shadow_free (hash_rss_shadow_free),
    .hash_rss_bank        (hash_rss_bank),
    .search_init_done     (search_init_done),
    .engine_empty         (engine_empty),
    .events               (events)
  );

endmodule
