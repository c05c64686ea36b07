// Unit testbench of the miss tracker with the flow cache, the result arbiter and a search stand-in.
module tb_tracker;

  import cal_pkg::*;
  import cal_cache_pkg::*;

  // SETTINGS
  localparam int unsigned MaxFlows = 4096;
  localparam int unsigned WatchdogCycles = 30000;
  localparam logic [ACTION_WIDTH-1:0] DefaultAction = 16'hD00D;
  localparam logic [ACTION_WIDTH-1:0] ExceptionAction = 16'hEEE1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT WIRING
  logic                                 pipe_hold;
  cal_cfg_t                             cfg;
  logic                                 parser_valid_s7;
  cal_parse_t                           parser_result_s7;
  cal_sideband_t                        parser_sideband_s7;
  logic          [ CACHE_SET_WIDTH-1:0] hash_cache_set_s7;
  logic          [     QUEUE_WIDTH-1:0] hash_queue_s7;
  logic          [     QUEUE_WIDTH-1:0] hash_queue_s8;
  logic          [     QUEUE_WIDTH-1:0] hash_queue_s9;
  logic                                 cache_tracker_alloc_valid_d;
  logic          [   MISS_ID_WIDTH-1:0] cache_tracker_alloc_entry_d;
  logic          [ CACHE_SET_WIDTH-1:0] cache_tracker_alloc_set_d;
  logic          [ CACHE_WAY_WIDTH-1:0] cache_tracker_alloc_way_d;
  logic                                 cache_tracker_alloc_epoch_d;
  logic          [  PIPE_SEQ_WIDTH-1:0] cache_tracker_alloc_seq_d;
  logic                                 cache_tracker_merge_valid_d;
  logic          [   MISS_ID_WIDTH-1:0] cache_tracker_merge_entry_d;
  logic          [    HANDLE_WIDTH-1:0] cache_tracker_handle_d;
  logic          [     QUEUE_WIDTH-1:0] cache_tracker_queue_d;
  logic                                 tracker_cache_entry_avail;
  logic          [   MISS_ID_WIDTH-1:0] tracker_cache_free_entry;
  logic          [     POOL_ID_WIDTH:0] tracker_cache_pool_free;
  logic          [    MISS_ENTRIES-1:0] tracker_cache_entry_drained;
  cal_rule_ref_t [    MISS_ENTRIES-1:0] tracker_cache_entry_result;
  logic                                 tracker_cache_fill_valid;
  logic          [   MISS_ID_WIDTH-1:0] tracker_cache_fill_entry;
  logic          [ CACHE_SET_WIDTH-1:0] tracker_cache_fill_set;
  logic          [ CACHE_WAY_WIDTH-1:0] tracker_cache_fill_way;
  cal_rule_ref_t                        tracker_cache_fill_result;
  logic                                 cache_tracker_fill_ready;
  logic                                 cache_tracker_free_valid;
  logic          [   MISS_ID_WIDTH-1:0] cache_tracker_free_entry;
  logic                                 cache_search_req_valid_d;
  logic          [   MISS_ID_WIDTH-1:0] cache_search_req_entry_d;
  cal_key_t                             cache_search_req_key_d;
  logic                                 cache_search_req_epoch_d;
  logic                                 cache_search_act_read_d;
  logic          [RULE_INDEX_WIDTH-1:0] cache_search_act_index_d;
  logic                                 search_cache_act_starve;
  logic                                 cache_arb_valid_s10;
  cal_result_t                          cache_arb_result_s10;
  logic                                 cache_arb_use_act_ram_s10;
  logic                                 arb_cache_full;
  logic          [                 2:0] cache_valid_stages;
  logic          [                 2:0] cache_epoch_stages;
  logic                                 cache_empty;
  logic                                 cache_event_hit;
  logic                                 cache_event_merge;
  logic                                 cache_event_miss;
  logic                                 cache_event_fill;
  logic                                 cache_event_evict;
  logic                                 cache_event_stall;
  logic                                 search_tracker_resp_valid;
  logic          [   MISS_ID_WIDTH-1:0] search_tracker_resp_entry;
  cal_rule_ref_t                        search_tracker_resp_result;
  logic          [    ACTION_WIDTH-1:0] search_tracker_resp_action;
  logic          [    ACTION_WIDTH-1:0] search_arb_act_data;
  logic                                 tracker_arb_valid;
  cal_result_t                          tracker_arb_result;
  logic                                 arb_tracker_ready;
  logic          [  PIPE_SEQ_WIDTH-1:0] arb_tracker_pipe_done;
  logic                                 tracker_empty;
  logic                                 cache_tracker_alloc_pred_valid_d;
  logic          [   MISS_ID_WIDTH-1:0] cache_tracker_alloc_pred_d;
  logic          [    MISS_ENTRIES-1:0] tracker_cache_entry_epoch;
  logic                                 tracker_cache_fill_taken_over;
  logic          [                 1:0] tracker_update_epoch_busy;
  logic                                 res_valid;
  logic                                 res_ready;
  cal_result_t                          res_result;
  logic                                 arb_empty;
  logic                                 arb_event_result;
  logic                                 arb_event_exception;

  logic                                 update_epoch;
  logic                                 update_cache_pending_valid;
  logic                                 update_cache_pending_insert;
  cal_key_t                             update_cache_pending_value;
  cal_key_t                             update_cache_pending_mask;
  logic          [RULE_INDEX_WIDTH-1:0] update_cache_pending_index;
  logic                                 update_cache_scrub_start;
  logic                                 cache_update_scrub_done;
  // The predecessors and takeovers here are made up by the testbench, so the cache keeps
  // writing every fill and its own predecessor outputs are not used.
  logic                                 cache_pred_valid_unused;
  logic          [   MISS_ID_WIDTH-1:0] cache_pred_unused;

  // Fragment table side. With +frag_tags some headers carry a write-back tag, and the
  // write-back ready is random.
  logic                                 frag_cache_tag_valid_d;
  cal_frag_tag_t                        frag_cache_tag_d;
  logic                                 frag_arb_wb_ready;
  logic                                 cache_frag_pop_d;
  logic                                 cache_tracker_tag_valid_d;
  cal_frag_tag_t                        cache_tracker_tag_d;
  logic                                 cache_arb_tag_valid_s10;
  cal_frag_tag_t                        cache_arb_tag_s10;
  logic                                 tracker_arb_tag_valid;
  cal_frag_tag_t                        tracker_arb_tag;
  logic                                 arb_frag_release_ready;
  logic                                 arb_frag_wb_valid;
  cal_frag_tag_t                        arb_frag_wb_tag;
  cal_frag_result_t                     arb_frag_wb_result;

  cal_flow_cache u_cache (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .pipe_hold                       (pipe_hold),
      .cfg                             (cfg),
      .parser_valid_s7                 (parser_valid_s7),
      .parser_result_s7                (parser_result_s7),
      .parser_sideband_s7              (parser_sideband_s7),
      .hash_cache_set_s7               (hash_cache_set_s7),
      .hash_queue_s9                   (hash_queue_s9),
      .update_epoch                    (update_epoch),
      .update_cache_pending_valid      (update_cache_pending_valid),
      .update_cache_pending_insert     (update_cache_pending_insert),
      .update_cache_pending_value      (update_cache_pending_value),
      .update_cache_pending_mask       (update_cache_pending_mask),
      .update_cache_pending_index      (update_cache_pending_index),
      .update_cache_scrub_start        (update_cache_scrub_start),
      .cache_update_scrub_done         (cache_update_scrub_done),
      .hash_cache_flush                (1'b0),
      .cache_frag_pop_d                (cache_frag_pop_d),
      .frag_cache_bypass_d             (1'b0),
      .frag_cache_tag_valid_d          (frag_cache_tag_valid_d),
      .frag_cache_tag_d                (frag_cache_tag_d),
      .frag_cache_hold_req             (1'b0),
      .cache_tracker_alloc_valid_d     (cache_tracker_alloc_valid_d),
      .cache_tracker_alloc_entry_d     (cache_tracker_alloc_entry_d),
      .cache_tracker_alloc_set_d       (cache_tracker_alloc_set_d),
      .cache_tracker_alloc_way_d       (cache_tracker_alloc_way_d),
      .cache_tracker_alloc_epoch_d     (cache_tracker_alloc_epoch_d),
      .cache_tracker_alloc_seq_d       (cache_tracker_alloc_seq_d),
      .cache_tracker_alloc_pred_valid_d(cache_pred_valid_unused),
      .cache_tracker_alloc_pred_d      (cache_pred_unused),
      .cache_tracker_merge_valid_d     (cache_tracker_merge_valid_d),
      .cache_tracker_merge_entry_d     (cache_tracker_merge_entry_d),
      .cache_tracker_handle_d          (cache_tracker_handle_d),
      .cache_tracker_queue_d           (cache_tracker_queue_d),
      .cache_tracker_tag_valid_d       (cache_tracker_tag_valid_d),
      .cache_tracker_tag_d             (cache_tracker_tag_d),
      .tracker_cache_entry_avail       (tracker_cache_entry_avail),
      .tracker_cache_free_entry        (tracker_cache_free_entry),
      .tracker_cache_pool_free         (tracker_cache_pool_free),
      .tracker_cache_entry_drained     (tracker_cache_entry_drained),
      .tracker_cache_entry_result      (tracker_cache_entry_result),
      .tracker_cache_entry_epoch       (tracker_cache_entry_epoch),
      .tracker_cache_fill_valid        (tracker_cache_fill_valid),
      .tracker_cache_fill_entry        (tracker_cache_fill_entry),
      .tracker_cache_fill_set          (tracker_cache_fill_set),
      .tracker_cache_fill_way          (tracker_cache_fill_way),
      .tracker_cache_fill_result       (tracker_cache_fill_result),
      .tracker_cache_fill_taken_over   (1'b0),
      .cache_tracker_fill_ready        (cache_tracker_fill_ready),
      .cache_tracker_free_valid        (cache_tracker_free_valid),
      .cache_tracker_free_entry        (cache_tracker_free_entry),
      .cache_search_req_valid_d        (cache_search_req_valid_d),
      .cache_search_req_entry_d        (cache_search_req_entry_d),
      .cache_search_req_key_d          (cache_search_req_key_d),
      .cache_search_req_epoch_d        (cache_search_req_epoch_d),
      .cache_search_act_read_d         (cache_search_act_read_d),
      .cache_search_act_index_d        (cache_search_act_index_d),
      .search_cache_act_starve         (search_cache_act_starve),
      .cache_arb_valid_s10             (cache_arb_valid_s10),
      .cache_arb_result_s10            (cache_arb_result_s10),
      .cache_arb_use_act_ram_s10       (cache_arb_use_act_ram_s10),
      .cache_arb_tag_valid_s10         (cache_arb_tag_valid_s10),
      .cache_arb_tag_s10               (cache_arb_tag_s10),
      .arb_cache_full                  (arb_cache_full),
      .cache_valid_stages              (cache_valid_stages),
      .cache_epoch_stages              (cache_epoch_stages),
      .cache_empty                     (cache_empty),
      .cache_event_hit                 (cache_event_hit),
      .cache_event_merge               (cache_event_merge),
      .cache_event_miss                (cache_event_miss),
      .cache_event_fill                (cache_event_fill),
      .cache_event_evict               (cache_event_evict),
      .cache_event_stall               (cache_event_stall)
  );

  cal_miss_tracker u_tracker (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .cfg                             (cfg),
      .cache_tracker_alloc_valid_d     (cache_tracker_alloc_valid_d),
      .cache_tracker_alloc_entry_d     (cache_tracker_alloc_entry_d),
      .cache_tracker_alloc_set_d       (cache_tracker_alloc_set_d),
      .cache_tracker_alloc_way_d       (cache_tracker_alloc_way_d),
      .cache_tracker_alloc_epoch_d     (cache_tracker_alloc_epoch_d),
      .cache_tracker_alloc_seq_d       (cache_tracker_alloc_seq_d),
      .cache_tracker_alloc_pred_valid_d(cache_tracker_alloc_pred_valid_d),
      .cache_tracker_alloc_pred_d      (cache_tracker_alloc_pred_d),
      .cache_tracker_merge_valid_d     (cache_tracker_merge_valid_d),
      .cache_tracker_merge_entry_d     (cache_tracker_merge_entry_d),
      .cache_tracker_handle_d          (cache_tracker_handle_d),
      .cache_tracker_queue_d           (cache_tracker_queue_d),
      .cache_tracker_tag_valid_d       (cache_tracker_tag_valid_d),
      .cache_tracker_tag_d             (cache_tracker_tag_d),
      .tracker_cache_entry_avail       (tracker_cache_entry_avail),
      .tracker_cache_free_entry        (tracker_cache_free_entry),
      .tracker_cache_pool_free         (tracker_cache_pool_free),
      .tracker_cache_entry_drained     (tracker_cache_entry_drained),
      .tracker_cache_entry_result      (tracker_cache_entry_result),
      .tracker_cache_entry_epoch       (tracker_cache_entry_epoch),
      .tracker_cache_fill_valid        (tracker_cache_fill_valid),
      .tracker_cache_fill_entry        (tracker_cache_fill_entry),
      .tracker_cache_fill_set          (tracker_cache_fill_set),
      .tracker_cache_fill_way          (tracker_cache_fill_way),
      .tracker_cache_fill_result       (tracker_cache_fill_result),
      .tracker_cache_fill_taken_over   (tracker_cache_fill_taken_over),
      .cache_tracker_fill_ready        (cache_tracker_fill_ready),
      .cache_tracker_free_valid        (cache_tracker_free_valid),
      .cache_tracker_free_entry        (cache_tracker_free_entry),
      .search_tracker_resp_valid       (search_tracker_resp_valid),
      .search_tracker_resp_entry       (search_tracker_resp_entry),
      .search_tracker_resp_result      (search_tracker_resp_result),
      .search_tracker_resp_action      (search_tracker_resp_action),
      .tracker_arb_valid               (tracker_arb_valid),
      .tracker_arb_result              (tracker_arb_result),
      .tracker_arb_tag_valid           (tracker_arb_tag_valid),
      .tracker_arb_tag                 (tracker_arb_tag),
      .arb_tracker_ready               (arb_tracker_ready),
      .arb_tracker_pipe_done           (arb_tracker_pipe_done),
      .tracker_empty                   (tracker_empty),
      .tracker_update_epoch_busy       (tracker_update_epoch_busy)
  );

  cal_result_arb u_arb (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cache_arb_valid_s10      (cache_arb_valid_s10),
      .cache_arb_result_s10     (cache_arb_result_s10),
      .cache_arb_use_act_ram_s10(cache_arb_use_act_ram_s10),
      .cache_arb_tag_valid_s10  (cache_arb_tag_valid_s10),
      .cache_arb_tag_s10        (cache_arb_tag_s10),
      .frag_arb_valid_s10       (1'b0),
      .frag_arb_result_s10      ('0),
      .search_arb_act_data      (search_arb_act_data),
      .arb_cache_full           (arb_cache_full),
      .tracker_arb_valid        (tracker_arb_valid),
      .tracker_arb_result       (tracker_arb_result),
      .tracker_arb_tag_valid    (tracker_arb_tag_valid),
      .tracker_arb_tag          (tracker_arb_tag),
      .arb_tracker_ready        (arb_tracker_ready),
      .arb_tracker_pipe_done    (arb_tracker_pipe_done),
      .frag_arb_release_valid   (1'b0),
      .frag_arb_release_result  ('0),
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

  // KNOBS AND BOOKKEEPING
  string           test_name;
  int unsigned     header_count;
  int unsigned     gap_percent;
  int unsigned     ready_percent;
  int unsigned     starve_percent;
  int unsigned     delay_min;
  int unsigned     delay_max;
  int unsigned     checks;
  longint unsigned cycle;
  longint unsigned last_progress;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      $fatal(1, "ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // FLOWS
  // Each flow has a random key with its number in the VNI field, and a cache set chosen by
  // the test, so the tests can crowd a set.
  cal_key_t                          flow_key   [MaxFlows];
  logic        [CACHE_SET_WIDTH-1:0] flow_set   [MaxFlows];
  int unsigned                       flow_total;

  function automatic int unsigned new_flow(input logic [CACHE_SET_WIDTH-1:0] set);
    logic [KEY_WIDTH-1:0] bits;
    if (flow_total >= MaxFlows) begin
      $fatal(1, "ERROR flow table full");
    end
    for (int unsigned position = 0; position < KEY_WIDTH; position += 32) begin
      bits[position+:32] = $urandom();
    end
    flow_key[flow_total]     = cal_key_t'(bits);
    flow_key[flow_total].vni = VNI_WIDTH'(flow_total);
    flow_set[flow_total]     = set;
    flow_total++;
    return flow_total - 1;
  endfunction

  // RULE STAND-IN
  // The search answer depends on the key alone. A fold of its 32-bit words gives the rule
  // index, and one key in eight matches no rule.
  function automatic cal_rule_ref_t rule_of_key(input cal_key_t key);
    logic          [KEY_WIDTH+31:0] padded;
    logic          [          31:0] fold;
    cal_rule_ref_t                  rule;
    padded = {32'd0, key};
    fold   = 32'h9E37_79B9;
    for (int unsigned position = 0; position < KEY_WIDTH; position += 32) begin
      fold = {fold[26:0], fold[31:27]} ^ padded[position+:32];
    end
    rule.no_match = fold[2:0] == 3'd0;
    rule.index    = fold[14:3];
    return rule;
  endfunction

  function automatic logic [ACTION_WIDTH-1:0] action_of_index(
      input logic [RULE_INDEX_WIDTH-1:0] index);
    return 16'h0211 + ACTION_WIDTH'(index) * 16'd5;
  endfunction

  function automatic logic [ACTION_WIDTH-1:0] action_of_rule(input cal_rule_ref_t rule);
    return rule.no_match ? DefaultAction : action_of_index(rule.index);
  endfunction

  function automatic logic [QUEUE_WIDTH-1:0] queue_of_handle(input logic [HANDLE_WIDTH-1:0] handle);
    return QUEUE_WIDTH'(handle * 3 + 1);
  endfunction

  // REPLACEMENT MODEL
  // Written from the replacement rule alone and without timing. Every lookup applies in header
  // order and a miss makes its way valid at once.
  bit                           model_used   [CACHE_SETS] [CACHE_WAYS];
  int unsigned                  model_owner  [CACHE_SETS] [CACHE_WAYS];
  logic        [PLRU_WIDTH-1:0] model_plru   [CACHE_SETS];
  int unsigned                  model_hits;
  int unsigned                  model_misses;
  int unsigned                  model_evicts;

  task automatic model_reset();
    for (int unsigned set = 0; set < CACHE_SETS; set++) begin
      model_plru[set] = '0;
      for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
        model_used[set][way] = 1'b0;
      end
    end
    model_hits   = 0;
    model_misses = 0;
    model_evicts = 0;
  endtask

  function automatic logic [PLRU_WIDTH-1:0] plru_after_touch(input logic [PLRU_WIDTH-1:0] plru,
                                                             input int unsigned way);
    logic [PLRU_WIDTH-1:0] touched = plru;
    touched[0] = way < 2;
    if (way < 2) begin
      touched[1] = way == 0;
    end else begin
      touched[2] = way == 2;
    end
    return touched;
  endfunction

  task automatic model_lookup(input int unsigned flow);
    int unsigned set = flow_set[flow];
    int          chosen = -1;
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      if (model_used[set][way] && model_owner[set][way] == flow) begin
        chosen = way;
      end
    end
    if (chosen >= 0) begin
      model_hits++;
    end else begin
      model_misses++;
      for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
        if (!model_used[set][way]) begin
          chosen = way;
        end
      end
      if (chosen < 0) begin
        chosen = model_plru[set][0] ? (model_plru[set][2] ? 3 : 2) : (model_plru[set][1] ? 1 : 0);
        model_evicts++;
      end
      model_used[set][chosen]  = 1'b1;
      model_owner[set][chosen] = flow;
    end
    model_plru[set] = plru_after_touch(model_plru[set], chosen);
  endtask

  // HEADERS IN FLIGHT
  typedef struct {
    int unsigned flow;
    cal_exc_e    exception;
  } stimulus_t;

  stimulus_t   send_q              [              $];
  bit          handle_busy         [1<<HANDLE_WIDTH];
  int unsigned handle_flow         [1<<HANDLE_WIDTH];
  cal_exc_e    handle_exception    [1<<HANDLE_WIDTH];
  bit          handle_tagged       [1<<HANDLE_WIDTH];
  int unsigned flow_pending        [       MaxFlows] [$];
  int unsigned next_handle;
  int unsigned in_flight;
  int unsigned results_seen;

  // DUT COUNTERS AND COVERAGE
  int unsigned dut_hits;
  int unsigned dut_merges;
  int unsigned dut_misses;
  int unsigned dut_fills;
  int unsigned dut_evicts;
  int unsigned released_results;
  int unsigned pool_empty_cycles;
  int unsigned entries_full_cycles;
  int unsigned max_searches;

  // SEARCH STAND-IN
  typedef struct {
    int unsigned     entry;
    longint unsigned due;
    cal_rule_ref_t   rule;
  } search_t;

  search_t                         searches               [              $];
  bit                              entry_searching        [   MISS_ENTRIES];

  // ENTRY SHADOW
  // What the ports showed of each entry, for the epoch, predecessor and takeover checks. In
  // predecessor mode every allocation may name a live entry as the owner it takes over, as the
  // hitless update will do for a stale pending way.
  bit                              entry_live             [   MISS_ENTRIES];
  bit                              entry_unresolved       [   MISS_ENTRIES];
  bit                              entry_epoch            [   MISS_ENTRIES];
  bit                              entry_taken_over       [   MISS_ENTRIES];
  int                              entry_pred             [   MISS_ENTRIES];
  int unsigned                     entry_pred_generation  [   MISS_ENTRIES];
  int unsigned                     entry_generation       [   MISS_ENTRIES];
  int                              handle_pred            [1<<HANDLE_WIDTH];
  int unsigned                     handle_pred_generation [1<<HANDLE_WIDTH];
  bit                              pred_mode;
  int unsigned                     epoch_percent;
  int unsigned                     pred_links;
  int unsigned                     taken_over_fills;
  logic                            pred_candidate_valid_q;
  logic        [MISS_ID_WIDTH-1:0] pred_candidate_q;

  // FREE ENTRY OFFER
  localparam int unsigned OfferCycles = 3;  // from the free to the offer, with a cycle spare
  bit                              offer_held_q;
  logic        [MISS_ID_WIDTH-1:0] offer_entry_q;
  int unsigned                     entry_free_cycles      [   MISS_ENTRIES];

  assign cache_tracker_alloc_pred_valid_d = pred_mode && pred_candidate_valid_q;
  assign cache_tracker_alloc_pred_d       = pred_candidate_q;

  task automatic clear_bookkeeping();
    send_q.delete();
    searches.delete();
    for (int unsigned handle = 0; handle < (1 << HANDLE_WIDTH); handle++) begin
      handle_busy[handle] = 1'b0;
    end
    for (int unsigned flow = 0; flow < MaxFlows; flow ++) begin
      flow_pending[flow].delete();
    end
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      entry_searching[entry]  = 1'b0;
      entry_live[entry]       = 1'b0;
      entry_unresolved[entry] = 1'b0;
      entry_pred[entry]       = -1;
    end
    pred_candidate_valid_q = 1'b0;
    in_flight = 0;
    dut_hits = 0;
    dut_merges = 0;
    dut_misses = 0;
    dut_fills = 0;
    dut_evicts = 0;
    model_reset();
  endtask

  // CLOCKED STAND-INS AND MONITORS
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      parser_valid_s7           <= 1'b0;
      parser_result_s7          <= '0;
      parser_sideband_s7        <= '0;
      hash_cache_set_s7         <= '0;
      hash_queue_s7             <= '0;
      hash_queue_s8             <= '0;
      hash_queue_s9             <= '0;
      search_tracker_resp_valid <= 1'b0;
      search_cache_act_starve   <= 1'b0;
      res_ready                 <= 1'b0;
      res_blocked = 1'b0;
      wb_seen = 1'b0;
      last_progress = cycle;
      offer_held_q = 1'b0;
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        entry_free_cycles[entry] = 0;
      end
    end else begin
      // Counter events
      dut_hits += int'(cache_event_hit);
      dut_merges += int'(cache_event_merge);
      dut_misses += int'(cache_event_miss);
      dut_fills += int'(cache_event_fill);
      dut_evicts += int'(cache_event_evict);
      if (tracker_cache_pool_free == '0) begin
        pool_empty_cycles++;
      end
      if (!tracker_cache_entry_avail) begin
        entries_full_cycles++;
      end
      check(tracker_cache_pool_free <= (POOL_ID_WIDTH + 1)'(POOL_SLOTS),
            "pool free count above 64");

      // Entry shadow, checked against the state before this edge and then advanced
      begin
        automatic logic [1:0] busy = '0;
        for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
          if (entry_live[entry] && entry_unresolved[entry]) begin
            busy[entry_epoch[entry]] = 1'b1;
          end
          if (entry_live[entry]) begin
            check(tracker_cache_entry_epoch[entry] == entry_epoch[entry], $sformatf(
                  "entry %0d epoch differs from its allocation", entry));
          end
        end
        check(tracker_update_epoch_busy == busy, $sformatf(
              "epoch busy %b, entries show %b", tracker_update_epoch_busy, busy));
      end

      // Free entry offer
      // An offer is withdrawn only by the alloc that takes it, and an entry that has been free
      // for a few cycles must be on offer, because a miss at D waits for it otherwise.
      if (offer_held_q) begin
        check(tracker_cache_entry_avail && (tracker_cache_free_entry == offer_entry_q), $sformatf(
              "offered entry %0d withdrawn without an alloc, now avail %0b entry %0d",
              offer_entry_q, tracker_cache_entry_avail, tracker_cache_free_entry));
      end
      offer_held_q  = tracker_cache_entry_avail && !cache_tracker_alloc_valid_d;
      offer_entry_q = tracker_cache_free_entry;
      begin
        automatic bit settled = 1'b0;
        for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
          entry_free_cycles[entry] = entry_live[entry] ? 0 : entry_free_cycles[entry] + 1;
          settled |= entry_free_cycles[entry] > OfferCycles;
        end
        check(!settled || tracker_cache_entry_avail,
              "an entry has been free for a while and none is offered");
      end
      if (tracker_arb_valid && arb_tracker_ready) begin
        automatic logic [HANDLE_WIDTH-1:0] handle = tracker_arb_result.handle;
        automatic int pred = handle_pred[handle];
        if (pred >= 0) begin
          check(
              entry_generation[pred] != handle_pred_generation[handle] || !entry_live[pred]
                || tracker_cache_entry_drained[pred],
              $sformatf("handle %0d released before its predecessor entry %0d drained", handle, pred
              ));
        end
      end
      if (tracker_cache_fill_valid && cache_tracker_fill_ready) begin
        check(tracker_cache_fill_taken_over == entry_taken_over[tracker_cache_fill_entry],
              $sformatf(
              "fill of entry %0d: takeover flag %0b, expected %0b",
              tracker_cache_fill_entry,
              tracker_cache_fill_taken_over,
              entry_taken_over[tracker_cache_fill_entry]
              ));
        taken_over_fills += int'(tracker_cache_fill_taken_over);
        entry_unresolved[tracker_cache_fill_entry] = 1'b0;
      end
      if (cache_tracker_free_valid) begin
        entry_live[cache_tracker_free_entry] = 1'b0;
      end
      if (cache_tracker_alloc_valid_d) begin
        automatic int unsigned entry = cache_tracker_alloc_entry_d;
        check(!entry_live[entry], $sformatf("entry %0d allocated while live", entry));
        entry_live[entry]       = 1'b1;
        entry_unresolved[entry] = 1'b1;
        entry_epoch[entry]      = cache_tracker_alloc_epoch_d;
        entry_taken_over[entry] = 1'b0;
        entry_generation[entry]++;
        entry_pred[entry] = -1;
        if (cache_tracker_alloc_pred_valid_d) begin
          entry_pred[entry] = cache_tracker_alloc_pred_d;
          entry_pred_generation[entry] = entry_generation[cache_tracker_alloc_pred_d];
          entry_taken_over[cache_tracker_alloc_pred_d] = 1'b1;
          pred_links++;
        end
        handle_pred[cache_tracker_handle_d]            = entry_pred[entry];
        handle_pred_generation[cache_tracker_handle_d] = entry_pred_generation[entry];
      end
      if (cache_tracker_merge_valid_d) begin
        handle_pred[cache_tracker_handle_d] = entry_pred[cache_tracker_merge_entry_d];
        handle_pred_generation[cache_tracker_handle_d] =
            entry_pred_generation[cache_tracker_merge_entry_d];
      end
      begin
        automatic int unsigned candidates[$];
        for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
          if (entry_live[entry]) begin
            candidates.push_back(entry);
          end
        end
        if (candidates.size() != 0) begin
          pred_candidate_valid_q <= ($urandom() % 100) < 60;
          pred_candidate_q <= MISS_ID_WIDTH'(candidates[$urandom() % candidates.size()]);
        end else begin
          pred_candidate_valid_q <= 1'b0;
          pred_candidate_q <= '0;
        end
      end

      // Write-backs
      // A tagged header's result must enter the port together with its write-back, which
      // carries the header's tag and the result it leaves with.
      if (res_valid && !res_blocked) begin
        automatic logic [HANDLE_WIDTH-1:0] handle = res_result.handle;
        check(wb_seen == handle_tagged[handle], $sformatf(
              "handle %0d loaded with write-back %0b, tagged %0b", handle, wb_seen,
              handle_tagged[handle]));
        if (wb_seen) begin
          check(wb_tag_seen == tag_of_handle(handle), $sformatf(
                "handle %0d write-back tag differs", handle));
          check((wb_result_seen.action == res_result.action)
                && (wb_result_seen.queue == res_result.queue)
                && (wb_result_seen.exception == res_result.exception), $sformatf(
                "handle %0d write-back result differs from its result", handle));
          writebacks++;
        end
      end
      check(!arb_frag_wb_valid || frag_arb_wb_ready, "write-back without ready");
      res_blocked    = res_valid && !res_ready;
      wb_seen        = arb_frag_wb_valid;
      wb_tag_seen    = arb_frag_wb_tag;
      wb_result_seen = arb_frag_wb_result;
      if (tag_percent == 0) frag_arb_wb_ready <= 1'b1;
      else frag_arb_wb_ready <= ($urandom() % 100) < wb_ready_percent;

      // Results
      if (res_valid && res_ready) begin
        automatic logic [HANDLE_WIDTH-1:0] handle = res_result.handle;
        automatic int unsigned flow = handle_flow[handle];
        check(handle_busy[handle], $sformatf("result for handle %0d not in flight", handle));
        check(res_result.exception == handle_exception[handle], $sformatf(
              "handle %0d exception %0d, sent %0d",
              handle,
              res_result.exception,
              handle_exception[handle]
              ));
        if (handle_exception[handle] != EXC_NONE) begin
          check(res_result.action == ExceptionAction, "exception result action");
          check(res_result.queue == '0, "exception result queue");
        end else begin
          check(res_result.action == action_of_rule(rule_of_key(flow_key[flow])), $sformatf(
                "handle %0d flow %0d action %h expected %h",
                handle,
                flow,
                res_result.action,
                action_of_rule(
                    rule_of_key(flow_key[flow])
                )
                ));
          check(res_result.queue == queue_of_handle(handle), "result queue");
          check(flow_pending[flow].size() != 0 && flow_pending[flow][0] == handle, $sformatf(
                "flow %0d: handle %0d left before an earlier header of its flow", flow, handle));
          void'(flow_pending[flow].pop_front());
        end
        handle_busy[handle] = 1'b0;
        in_flight--;
        results_seen++;
        last_progress = cycle;
      end
      if (tracker_arb_valid && arb_tracker_ready) begin
        released_results++;
      end
      res_ready <= ($urandom() % 100) < ready_percent;

      // Search requests and answers, at most one answer a cycle, due ones in request order
      if (cache_search_req_valid_d) begin
        automatic search_t request;
        check(
            cache_tracker_alloc_valid_d && (cache_tracker_alloc_entry_d == cache_search_req_entry_d),
            "search request without its alloc");
        check(!entry_searching[cache_search_req_entry_d], $sformatf(
              "entry %0d allocated while its search is open", cache_search_req_entry_d));
        request.entry = cache_search_req_entry_d;
        request.due = cycle + delay_min + $urandom() % (delay_max - delay_min + 1);
        request.rule = rule_of_key(cache_search_req_key_d);
        entry_searching[request.entry] = 1'b1;
        searches.push_back(request);
        if (searches.size() > max_searches) begin
          max_searches = searches.size();
        end
      end
      search_tracker_resp_valid <= 1'b0;
      for (int index = 0; index < searches.size(); index++) begin
        if (searches[index].due <= cycle) begin
          search_tracker_resp_valid  <= 1'b1;
          search_tracker_resp_entry  <= MISS_ID_WIDTH'(searches[index].entry);
          search_tracker_resp_result <= searches[index].rule;
          search_tracker_resp_action <= action_of_rule(searches[index].rule);
          entry_searching[searches[index].entry] = 1'b0;
          searches.delete(index);
          break;
        end
      end

      // Action RAM stand-in, data valid only in the cycle after a read
      if (cache_search_act_read_d) search_arb_act_data <= action_of_index(cache_search_act_index_d);
      else search_arb_act_data <= ACTION_WIDTH'($urandom());
      search_cache_act_starve <= ($urandom() % 100) < starve_percent;

      // S7 register and the hash queue registers, all held by the pipeline hold
      if (!pipe_hold) begin
        automatic bit offer = send_q.size() != 0;
        hash_queue_s9 <= hash_queue_s8;
        hash_queue_s8 <= hash_queue_s7;
        if (offer) offer = ($urandom() % 100) >= gap_percent;
        if (offer && !handle_busy[next_handle]) begin
          automatic stimulus_t stimulus = send_q.pop_front();
          automatic logic [HANDLE_WIDTH-1:0] handle = HANDLE_WIDTH'(next_handle);
          next_handle              = (next_handle + 1) % (1 << HANDLE_WIDTH);
          handle_busy[handle]      = 1'b1;
          handle_flow[handle]      = stimulus.flow;
          handle_exception[handle] = stimulus.exception;
          handle_tagged[handle]    = 1'b0;
          if (stimulus.exception == EXC_NONE) handle_tagged[handle] = ($urandom() % 100) < tag_percent;
          in_flight++;
          if (stimulus.exception == EXC_NONE) begin
            flow_pending[stimulus.flow].push_back(handle);
            model_lookup(stimulus.flow);
          end
          parser_valid_s7            <= 1'b1;
          parser_result_s7           <= '0;
          parser_result_s7.key       <= flow_key[stimulus.flow];
          parser_result_s7.exception <= stimulus.exception;
          parser_sideband_s7         <= '0;
          parser_sideband_s7.handle  <= handle;
          parser_sideband_s7.epoch   <= ($urandom() % 100) < epoch_percent;
          hash_cache_set_s7          <= flow_set[stimulus.flow];
          hash_queue_s7              <= queue_of_handle(handle);
        end else begin
          parser_valid_s7   <= 1'b0;
          parser_result_s7  <= cal_parse_t'({$urandom(), $urandom()});
          hash_cache_set_s7 <= CACHE_SET_WIDTH'($urandom());
          hash_queue_s7     <= QUEUE_WIDTH'($urandom());
        end
      end

      if (in_flight == 0 && send_q.size() == 0) begin
        last_progress = cycle;
      end
      if (cycle - last_progress > WatchdogCycles) begin
        $fatal(1, "ERROR watchdog: %0d headers in flight, %0d to send, no result for %0d cycles",
               in_flight, send_q.size(), WatchdogCycles);
      end
    end
  end

  // WRITE-BACK TAGS
  int unsigned      tag_percent;
  int unsigned      wb_ready_percent;
  int unsigned      writebacks;
  bit               res_blocked;
  bit               wb_seen;
  cal_frag_tag_t    wb_tag_seen;
  cal_frag_result_t wb_result_seen;

  function automatic cal_frag_tag_t tag_of_handle(input logic [HANDLE_WIDTH-1:0] handle);
    return cal_frag_tag_t'({handle ^ 12'hA5C, 1'b1});
  endfunction

  assign frag_cache_tag_valid_d = handle_tagged[cache_tracker_handle_d];
  assign frag_cache_tag_d = tag_of_handle(cache_tracker_handle_d);

  // PHASES
  task automatic send(input int unsigned flow, input cal_exc_e exception = EXC_NONE);
    stimulus_t stimulus;
    stimulus.flow      = flow;
    stimulus.exception = exception;
    send_q.push_back(stimulus);
    if (send_q.size() > 48) begin
      while (send_q.size() > 8) @(posedge clk);
    end
  endtask

  task automatic wait_sent();
    while (send_q.size() != 0) @(posedge clk);
  endtask

  task automatic wait_idle();
    int unsigned quiet = 0;
    wait_sent();
    while (quiet < 20) begin
      @(posedge clk);
      if (in_flight == 0 && searches.size() == 0 && cache_empty && arb_empty && tracker_empty
          && !tracker_cache_fill_valid && !tracker_arb_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // After a drain every entry and every pool slot must be free again.
  task automatic check_drained(input string label);
    check(tracker_empty, {label, ": tracker not empty after the drain"});
    check(tracker_cache_entry_avail, {label, ": no free entry after the drain"});
    check(tracker_cache_pool_free == (POOL_ID_WIDTH + 1)'(POOL_SLOTS), $sformatf(
          "%s: %0d pool slots free after the drain", label, tracker_cache_pool_free));
    check(tracker_cache_drained_none(), {label, ": an entry still reports drained"});
    check(dut_hits == model_hits, $sformatf("%s: HIT %0d, model %0d", label, dut_hits, model_hits));
    check(dut_misses == model_misses, $sformatf(
          "%s: MISS %0d, model %0d", label, dut_misses, model_misses));
    check(dut_evicts == model_evicts, $sformatf(
          "%s: EVICT %0d, model %0d", label, dut_evicts, model_evicts));
    check(dut_fills == model_misses, $sformatf(
          "%s: FILL %0d, model misses %0d", label, dut_fills, model_misses));
    check(dut_merges <= dut_hits, {label, ": MERGE above HIT"});
    $display("%s: hits %0d merges %0d misses %0d evicts %0d fills %0d released %0d", label,
             dut_hits, dut_merges, dut_misses, dut_evicts, dut_fills, released_results);
  endtask

  function automatic bit tracker_cache_drained_none();
    return tracker_cache_entry_drained == '0;
  endfunction

  // Every entry can be taken again. 32 new flows in separate sets with slow searches must all
  // be outstanding at once, and the 33rd must wait.
  task automatic census(input string label);
    int unsigned flows[$];
    int unsigned saved_min = delay_min;
    int unsigned saved_max = delay_max;
    int unsigned waited = 0;
    delay_min = 400;
    delay_max = 400;
    for (int unsigned count = 0; count <= MISS_ENTRIES; count++) begin
      flows.push_back(new_flow(CACHE_SET_WIDTH'(count * 7 + 3)));
    end
    foreach (flows[index]) begin
      send(flows[index]);
    end
    while (searches.size() < MISS_ENTRIES && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    check(searches.size() == MISS_ENTRIES, $sformatf(
          "%s: %0d searches open at once, expected every entry", label, searches.size()));
    repeat (8) @(posedge clk);
    check(searches.size() == MISS_ENTRIES && !tracker_cache_entry_avail, $sformatf(
          "%s: a 33rd miss was taken with every entry busy", label));
    delay_min = saved_min;
    delay_max = saved_max;
    wait_idle();
    check_drained({label, " census"});
  endtask

  // TESTS
  // Skewed random traffic with hot flows in crowded sets, many cold ones and runs of one flow
  task automatic run_skewed(input int unsigned headers);
    int unsigned hot[$];
    int unsigned cold[$];
    int unsigned previous;
    for (int unsigned count = 0; count < 24; count++) begin
      hot.push_back(new_flow(CACHE_SET_WIDTH'(40 + 2 * (count % 4))));
    end
    for (int unsigned count = 0; count < 400; count++) begin
      cold.push_back(new_flow(CACHE_SET_WIDTH'($urandom())));
    end
    previous = hot[0];
    for (int unsigned count = 0; count < headers; count++) begin
      automatic int unsigned roll = $urandom() % 100;
      automatic int unsigned flow;
      automatic cal_exc_e exception;
      if (roll < 35) begin
        flow = previous;
      end else if (roll < 75) begin
        flow = hot[$urandom()%hot.size()];
      end else begin
        flow = cold[$urandom()%cold.size()];
      end
      exception = EXC_NONE;
      if ($urandom() % 100 < 3) exception = cal_exc_e'(1 + $urandom() % 5);
      send(flow, exception);
      previous = flow;
    end
    wait_idle();
  endtask

  task automatic test_random();
    epoch_percent = 50;
    run_skewed(header_count);
    check_drained("random");
    census("random");
  endtask

  // Every allocation may name a live entry as its predecessor. Chains then wait for their
  // predecessor to drain, and the predecessor's fill carries the takeover flag.
  task automatic test_pred();
    pred_mode     = 1'b1;
    epoch_percent = 30;
    run_skewed(header_count);
    check_drained("predecessors");
    check(pred_links > 100, $sformatf("only %0d predecessor links", pred_links));
    check(taken_over_fills > 100, $sformatf("only %0d fills flagged taken over", taken_over_fills));
    $display("MEASURE tracker_pred_links %0d taken_over_fills %0d", pred_links, taken_over_fills);
    census("predecessors");
  endtask

  // Slow searches fill the pool with long chains, then take every entry
  task automatic test_chains();
    int unsigned flows[$];
    delay_min     = 150;
    delay_max     = 300;
    ready_percent = 60;
    for (int unsigned count = 0; count < 6; count++) begin
      flows.push_back(new_flow(CACHE_SET_WIDTH'(100 + count)));
    end
    for (int unsigned count = 0; count < 200; count++) begin
      int unsigned pick = 0;
      if ($urandom() % 100 >= 80) pick = 1 + $urandom() % 5;
      send(flows[pick]);
    end
    wait_idle();
    check_drained("chains");
    check(pool_empty_cycles > 0, "the pool never ran out of slots");
    flows.delete();
    for (int unsigned count = 0; count < 60; count++) begin
      flows.push_back(new_flow(CACHE_SET_WIDTH'(200 + count)));
    end
    for (int unsigned round = 0; round < 3; round++) begin
      foreach (flows[index]) begin
        send(flows[index]);
      end
    end
    wait_idle();
    check_drained("many misses");
    check(entries_full_cycles > 0, "the entries never ran out");
    census("chains");
  endtask

  // Twelve flows in one set, with four pending ways, victims that wait and packets around fills
  task automatic test_conflict();
    int unsigned flows[$];
    for (int unsigned count = 0; count < 12; count++) begin
      flows.push_back(new_flow(9'd77));
    end
    delay_min = 60;
    delay_max = 120;
    for (int unsigned count = 0; count < 600; count++) begin
      send(flows[$urandom()%flows.size()]);
    end
    wait_idle();
    check_drained("conflict, slow searches");
    delay_min     = 1;
    delay_max     = 12;
    gap_percent   = 40;
    ready_percent = 50;
    for (int unsigned round = 0; round < 60; round++) begin
      automatic int unsigned flow = flows[$urandom()%flows.size()];
      for (int unsigned count = 0; count < 10 + $urandom() % 30; count++) begin
        int unsigned pick = flow;
        if ($urandom() % 100 >= 85) pick = flows[$urandom() % flows.size()];
        send(pick);
      end
    end
    wait_idle();
    check_drained("conflict, around fills");
  endtask

  // A pipeline result of flow F waits in the arbiter while F is evicted and misses again with
  // a fast search, so the released result of the new miss must wait behind it.
  task automatic test_arb_order();
    delay_min = 1;
    delay_max = 2;
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned flows[$];
      for (int unsigned count = 0; count < 5; count++) begin
        flows.push_back(new_flow(CACHE_SET_WIDTH'(300 + round)));
      end
      ready_percent = 100;
      gap_percent   = 0;
      for (int unsigned count = 0; count < 4; count++) begin
        send(flows[count]);
      end
      wait_idle();
      ready_percent = 0;
      repeat (4) @(posedge clk);
      send(flows[0], EXC_BAD_IP);
      send(flows[0]);
      send(flows[1]);
      send(flows[2]);
      send(flows[4]);
      send(flows[0]);
      send(flows[0]);
      wait_sent();
      repeat (40 + $urandom() % 40) @(posedge clk);
      ready_percent = 30 + $urandom() % 70;
      wait_idle();
    end
    check_drained("arbiter order");
  endtask

  // One flow per round misses, then a back-to-back burst starts a little later each
  // round, so the burst meets the chain, the drain cycle, the fill and the hits after it.
  task automatic test_drain_race();
    gap_percent   = 0;
    ready_percent = 100;
    delay_min     = 12;
    delay_max     = 12;
    for (int unsigned offset = 0; offset < 48; offset++) begin
      automatic int unsigned flow = new_flow(CACHE_SET_WIDTH'(offset * 5));
      send(flow);
      wait_sent();
      repeat (offset) @(posedge clk);
      ready_percent = (offset % 3 == 0) ? 60 : 100;
      for (int unsigned count = 0; count < 12; count++) begin
        send(flow);
      end
      wait_idle();
    end
    check_drained("drain race");
    check(dut_merges > 0 && dut_hits > dut_merges, $sformatf(
          "drain race reached %0d merges and %0d other hits", dut_merges, dut_hits - dut_merges));
  endtask

  // Slow searches hold every entry but one, and each round a new miss arrives a little later,
  // so the last entry sits on offer through idle cycles before an alloc takes it.
  task automatic test_last_entry();
    gap_percent   = 0;
    ready_percent = 100;
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned flows[$];
      int unsigned waited = 0;
      delay_min = 500;
      delay_max = 500;
      for (int unsigned count = 0; count < MISS_ENTRIES; count++) begin
        flows.push_back(new_flow(CACHE_SET_WIDTH'(count * 13 + round * 5 + 1)));
      end
      for (int unsigned count = 0; count < MISS_ENTRIES - 1; count++) begin
        send(flows[count]);
      end
      while (searches.size() < MISS_ENTRIES - 1 && waited < 300) begin
        @(posedge clk);
        waited++;
      end
      check(searches.size() == MISS_ENTRIES - 1, $sformatf(
            "last entry round %0d: %0d searches open, expected %0d", round, searches.size(),
            MISS_ENTRIES - 1));

      repeat (1 + round * 7) @(posedge clk);
      check(tracker_cache_entry_avail, $sformatf("last entry round %0d: no entry offered", round));
      delay_min = 1;
      delay_max = 4;
      send(flows[MISS_ENTRIES-1]);
      waited = 0;
      while (searches.size() < MISS_ENTRIES && waited < 40) begin
        @(posedge clk);
        waited++;
      end
      check(searches.size() == MISS_ENTRIES, $sformatf(
            "last entry round %0d: the miss did not take the free entry", round));
      wait_idle();
    end
    check_drained("last entry");
  endtask

  // Reset in mid traffic, then a clean run from the reset state
  task automatic test_reset();
    int unsigned flows[$];
    for (int unsigned count = 0; count < 40; count++) begin
      flows.push_back(new_flow(CACHE_SET_WIDTH'(($urandom() % 8) * 3)));
    end
    for (int unsigned round = 0; round < 3; round++) begin
      delay_min = 5;
      delay_max = 90;
      for (int unsigned count = 0; count < 300; count++) begin
        stimulus_t stimulus;
        stimulus.flow      = flows[$urandom()%flows.size()];
        stimulus.exception = EXC_NONE;
        send_q.push_back(stimulus);
      end
      repeat (100 + $urandom() % 400) @(posedge clk);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      clear_bookkeeping();
      repeat (2) @(posedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      check(
          tracker_empty && tracker_cache_entry_avail
            && tracker_cache_pool_free == (POOL_ID_WIDTH + 1)'(POOL_SLOTS)
            && !tracker_arb_valid && !tracker_cache_fill_valid,
          "tracker not idle after reset");
      for (int unsigned count = 0; count < 400; count++) begin
        send(flows[$urandom()%flows.size()]);
      end
      wait_idle();
      check_drained($sformatf("after reset %0d", round));
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("headers=%d", header_count)) begin
      header_count = 5000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("frag_tags=%d", tag_percent)) begin
      tag_percent = 0;
    end
    wb_ready_percent            = 60;
    writebacks                  = 0;
    res_blocked                 = 1'b0;
    wb_seen                     = 1'b0;
    frag_arb_wb_ready           = 1'b1;
    for (int handle = 0; handle < (1 << HANDLE_WIDTH); handle++) begin
      handle_tagged[handle] = 1'b0;
    end
    rst_n                       = 1'b0;
    cycle                       = 0;
    checks                      = 0;
    flow_total                  = 0;
    next_handle                 = 0;
    results_seen                = 0;
    released_results            = 0;
    pool_empty_cycles           = 0;
    entries_full_cycles         = 0;
    max_searches                = 0;
    pred_mode                   = 1'b0;
    update_epoch                = 1'b0;
    update_cache_pending_valid  = 1'b0;
    update_cache_pending_insert = 1'b0;
    update_cache_pending_value  = '0;
    update_cache_pending_mask   = '0;
    update_cache_pending_index  = '0;
    update_cache_scrub_start    = 1'b0;
    epoch_percent               = 0;
    pred_links                  = 0;
    taken_over_fills            = 0;
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      entry_generation[entry] = 0;
    end
    gap_percent          = 10;
    ready_percent        = 70;
    starve_percent       = 3;
    delay_min            = 1;
    delay_max            = 80;
    cfg                  = '0;
    cfg.default_action   = DefaultAction;
    cfg.exception_action = ExceptionAction;
    clear_bookkeeping();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "random":     test_random();
      "chains":     test_chains();
      "conflict":   test_conflict();
      "arb_order":  test_arb_order();
      "reset":      test_reset();
      "pred":       test_pred();
      "drain_race": test_drain_race();
      "last_entry": test_last_entry();
      default:      $fatal(1, "ERROR unknown test %s", test_name);
    endcase

    check(in_flight == 0, "results missing at the end");
    check(released_results > 0, "no result was released by the tracker");
    check((tag_percent == 0) || (writebacks > 0), "no write-back was seen");
    $display("MEASURE tracker_%s_results %0d released %0d max_open_searches %0d writebacks %0d",
             test_name, results_seen, released_results, max_searches, writebacks);
    $display("RESULT PASS checks=%0d", checks);
    $finish;
  end

endmodule
