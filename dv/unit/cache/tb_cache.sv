// Unit testbench of the flow cache and the result arbiter with a behavioural miss tracker.
module tb_cache;

  import cal_pkg::*;
  import cal_cache_pkg::*;

  // SETTINGS
  localparam int unsigned MaxFlows = 4096;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned PoolSlots = POOL_SLOTS;
  localparam logic [ACTION_WIDTH-1:0] DefaultAction = 16'hDEF0;
  localparam logic [ACTION_WIDTH-1:0] ExceptionAction = 16'hE0E0;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT PORTS
  logic                                 pipe_hold;
  cal_cfg_t                             cfg;
  logic                                 parser_valid_s7;
  cal_parse_t                           parser_result_s7;
  cal_sideband_t                        parser_sideband_s7;
  logic          [ CACHE_SET_WIDTH-1:0] hash_cache_set_s7;
  logic          [     QUEUE_WIDTH-1:0] hash_queue_s7;
  logic          [     QUEUE_WIDTH-1:0] hash_queue_s8;
  logic          [     QUEUE_WIDTH-1:0] hash_queue_s9;
  logic                                 hash_cache_flush;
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
  logic          [    ACTION_WIDTH-1:0] search_arb_act_data;
  logic                                 tracker_arb_valid;
  cal_result_t                          tracker_arb_result;
  logic                                 arb_tracker_ready;
  logic          [  PIPE_SEQ_WIDTH-1:0] arb_tracker_pipe_done;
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
  logic                                 cache_tracker_alloc_pred_valid_d;
  logic          [   MISS_ID_WIDTH-1:0] cache_tracker_alloc_pred_d;
  logic          [    MISS_ENTRIES-1:0] tracker_cache_entry_epoch;
  logic                                 tracker_cache_fill_taken_over;

  // No post-update header reaches D here, so no entry is ever taken over.
  assign tracker_cache_fill_taken_over = 1'b0;

  // Fragment table side, idle in this testbench
  logic                                 cache_frag_pop_d;
  logic                                 cache_tracker_tag_valid_d;
  cal_frag_tag_t                        cache_tracker_tag_d;
  logic                                 cache_arb_tag_valid_s10;
  cal_frag_tag_t                        cache_arb_tag_s10;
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
      .hash_cache_flush                (hash_cache_flush),
      .cache_frag_pop_d                (cache_frag_pop_d),
      .frag_cache_bypass_d             (1'b0),
      .frag_cache_tag_valid_d          (1'b0),
      .frag_cache_tag_d                ('0),
      .frag_cache_hold_req             (1'b0),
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
      .tracker_arb_tag_valid    (1'b0),
      .tracker_arb_tag          ('0),
      .arb_tracker_ready        (arb_tracker_ready),
      .arb_tracker_pipe_done    (arb_tracker_pipe_done),
      .frag_arb_release_valid   (1'b0),
      .frag_arb_release_result  ('0),
      .arb_frag_release_ready   (arb_frag_release_ready),
      .arb_frag_wb_valid        (arb_frag_wb_valid),
      .arb_frag_wb_tag          (arb_frag_wb_tag),
      .arb_frag_wb_result       (arb_frag_wb_result),
      .frag_arb_wb_ready        (1'b1),
      .res_valid                (res_valid),
      .res_ready                (res_ready),
      .res_result               (res_result),
      .arb_empty                (arb_empty),
      .arb_event_result         (arb_event_result),
      .arb_event_exception      (arb_event_exception)
  );

  // TEST KNOBS
  string           test_name;
  int unsigned     gap_percent;
  int unsigned     ready_percent;
  int unsigned     starve_percent;
  int unsigned     search_delay_min;
  int unsigned     search_delay_max;
  int unsigned     checks;
  int unsigned     random_headers;
  longint unsigned cycle;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      $fatal(1, "ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // FLOWS
  // The flow number sits in the VNI field so that every key names its flow.
  cal_key_t                            flow_key   [MaxFlows];
  logic          [CACHE_SET_WIDTH-1:0] flow_set   [MaxFlows];
  cal_rule_ref_t                       flow_rule  [MaxFlows];
  int unsigned                         flow_count;

  function automatic cal_key_t random_key(input int unsigned flow);
    cal_key_t key;
    logic [KEY_WIDTH-1:0] bits;
    for (int unsigned word = 0; word * 32 < KEY_WIDTH; word++) begin
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        if (word * 32 + bit_index < KEY_WIDTH) begin
          bits[word*32+bit_index] = 1'($urandom() >> bit_index);
        end
      end
    end
    key     = cal_key_t'(bits);
    key.vni = VNI_WIDTH'(flow);
    return key;
  endfunction

  function automatic logic [ACTION_WIDTH-1:0] action_of_index(
      input logic [RULE_INDEX_WIDTH-1:0] index);
    return ACTION_WIDTH'(index) * 16'd7 + 16'h0103;
  endfunction

  function automatic logic [ACTION_WIDTH-1:0] expected_action(input int unsigned flow);
    return flow_rule[flow].no_match ? DefaultAction : action_of_index(flow_rule[flow].index);
  endfunction

  function automatic logic [QUEUE_WIDTH-1:0] queue_of_handle(input logic [HANDLE_WIDTH-1:0] handle);
    return QUEUE_WIDTH'(handle * 5 + 3);
  endfunction

  task automatic make_flows(input int unsigned count, input int unsigned set_base,
                            input int unsigned set_span, input int unsigned set_stride);
    if (flow_count + count > MaxFlows) begin
      $fatal(1, "ERROR more than %0d flows", MaxFlows);
    end
    for (int unsigned flow = flow_count; flow < flow_count + count; flow ++) begin
      flow_key[flow]  = random_key(flow);
      flow_set[flow]  = CACHE_SET_WIDTH'(set_base + ($urandom() % set_span) * set_stride);
      flow_rule[flow].no_match = ($urandom() % 8) == 0;
      flow_rule[flow].index    = RULE_INDEX_WIDTH'($urandom());
    end
    flow_count += count;
  endtask

  // STIMULUS
  typedef struct {
    int unsigned flow;
    cal_exc_e    exception;
  } stim_t;

  typedef struct {
    int unsigned flow;
    cal_exc_e          exception;
    longint unsigned   s7_cycle;
    bit                outstanding;
    bit                check_latency;
  } header_info_t;

  stim_t                 stim_q            [                $];
  header_info_t          header_info       [1 << HANDLE_WIDTH];
  int unsigned           next_handle;
  int unsigned           outstanding_count;
  int unsigned           flow_order        [         MaxFlows] [         $];
  int unsigned           d_order           [                $];
  bit                    latency_mode;
  longint unsigned       latency_max;

  // REPLACEMENT MODEL
  // Timing free: every lookup is applied in header order, a miss installs at once.
  bit                    model_valid       [       CACHE_SETS] [CACHE_WAYS];
  int unsigned           model_flow        [       CACHE_SETS] [CACHE_WAYS];
  logic            [2:0] model_tree        [       CACHE_SETS];
  int unsigned           model_hits;
  int unsigned           model_misses;
  int unsigned           model_evicts;
  int unsigned           dut_hits;
  int unsigned           dut_merges;
  int unsigned           dut_misses;
  int unsigned           dut_fills;
  int unsigned           dut_evicts;
  int unsigned           dut_stall_cycles;
  int unsigned           dropped_fills;
  bit                    header_epoch;

  // Staleness under the pending rule, written from the update rules
  function automatic bit flow_stale(input int unsigned flow);
    if (update_cache_pending_insert) begin
      return (flow_key[flow] & update_cache_pending_mask) == update_cache_pending_value;
    end
    return !flow_rule[flow].no_match && (flow_rule[flow].index == update_cache_pending_index);
  endfunction

  // At commit every stale way is gone, whether the scrub or the dropped fill removed it.
  task automatic model_commit();
    for (int unsigned set = 0; set < CACHE_SETS; set++) begin
      for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
        if (model_valid[set][way] && flow_stale(model_flow[set][way])) begin
          model_valid[set][way] = 1'b0;
        end
      end
    end
  endtask

  task automatic model_clear();
    for (int unsigned set = 0; set < CACHE_SETS; set++) begin
      model_tree[set] = '0;
      for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
        model_valid[set][way] = 1'b0;
      end
    end
  endtask

  function automatic logic [2:0] model_touch(input logic [2:0] tree, input int unsigned way);
    logic [2:0] result = tree;
    if (way < 2) begin
      result[0] = 1'b1;
      result[1] = (way == 0);
    end else begin
      result[0] = 1'b0;
      result[2] = (way == 2);
    end
    return result;
  endfunction

  // Returns -1 on a hit, else the victim way.
  function automatic int model_lookup(input int unsigned flow, output bit evict);
    int unsigned set = flow_set[flow];
    int          victim = -1;
    evict = 1'b0;
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      if (model_valid[set][way] && model_flow[set][way] == flow) begin
        model_tree[set] = model_touch(model_tree[set], way);
        return -1;
      end
    end
    for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
      if (!model_valid[set][way]) begin
        victim = way;
      end
    end
    if (victim < 0) begin
      victim = model_tree[set][0] ? (model_tree[set][2] ? 3 : 2) : (model_tree[set][1] ? 1 : 0);
      evict  = 1'b1;
    end
    model_valid[set][victim] = 1'b1;
    model_flow[set][victim]  = flow;
    model_tree[set]          = model_touch(model_tree[set], victim);
    return victim;
  endfunction

  // BEHAVIOURAL MISS TRACKER AND RULE SEARCH
  typedef struct {
    bit                         busy;
    int unsigned flow;
    logic [CACHE_SET_WIDTH-1:0] set;
    logic [CACHE_WAY_WIDTH-1:0] way;
    logic [PIPE_SEQ_WIDTH-1:0]  seq;
    bit                         ordered;
    bit                         searched;
    longint unsigned            search_done_cycle;
    cal_rule_ref_t              rule;
    logic [ACTION_WIDTH-1:0]    action;
    bit                         drained;
    bit                         fill_queued;
    bit                         fill_landed;
    bit                         epoch;
    logic [HANDLE_WIDTH-1:0]    chain[$];
  } entry_t;

  entry_t                                entries                      [MISS_ENTRIES];
  int unsigned                           pool_used;
  int unsigned                           fill_q                       [           $];
  int                                    presenting;
  int unsigned                           entries_busy_in_conflict_set;
  int unsigned                           all_pending_seen;
  int unsigned                           back_to_back_misses;
  int unsigned                           order_holds;
  int unsigned                           fill_wait;
  int unsigned                           fill_forced_seen;
  int unsigned                           install_forced_seen;
  int unsigned                           no_entry_cycles;
  int unsigned                           no_slot_cycles;
  int unsigned                           arb_full_cycles;
  int unsigned                           hold_cycles;
  int unsigned                           reset_cycles;
  longint unsigned                       last_alloc_cycle;
  logic            [CACHE_SET_WIDTH-1:0] last_alloc_set;
  int                                    conflict_set;
  bit                                    pending_alloc;
  bit                                    pending_merge;
  logic            [   HANDLE_WIDTH-1:0] pending_handle;
  logic            [CACHE_SET_WIDTH-1:0] pending_set;
  logic            [CACHE_WAY_WIDTH-1:0] pending_way;
  int unsigned                           starve_run;
  longint unsigned                       last_progress_cycle;

  task automatic tracker_reset();
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      entries[entry].busy = 1'b0;
      entries[entry].chain.delete();
    end
    pool_used = 0;
    fill_q.delete();
    presenting = -1;
  endtask

  function automatic int pick_free_entry();
    int unsigned candidates[$];
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      if (!entries[entry].busy) begin
        candidates.push_back(entry);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom()%candidates.size()];
  endfunction

  // Registered tracker outputs
  task automatic tracker_drive_outputs();
    automatic int free_entry = pick_free_entry();
    tracker_cache_entry_avail <= free_entry >= 0;
    tracker_cache_free_entry  <= MISS_ID_WIDTH'(free_entry >= 0 ? free_entry : 0);
    tracker_cache_pool_free   <= (POOL_ID_WIDTH + 1)'(PoolSlots - pool_used);
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      tracker_cache_entry_drained[entry] <= entries[entry].busy && entries[entry].drained;
      tracker_cache_entry_result[entry]  <= entries[entry].rule;
      tracker_cache_entry_epoch[entry]   <= entries[entry].epoch;
    end
  endtask

  // D ORDER CHECK
  // Called once per header that passes D, in D order, with what the DUT decided.
  task automatic d_event(input logic [HANDLE_WIDTH-1:0] handle, input int kind,
                         input logic [CACHE_SET_WIDTH-1:0] set,
                         input logic [CACHE_WAY_WIDTH-1:0] way);
    int unsigned expected_handle;
    int          victim;
    bit          evict;
    check(d_order.size() != 0, "header passed D that was never sent");
    expected_handle = d_order.pop_front();
    check(handle == HANDLE_WIDTH'(expected_handle), $sformatf(
          "D order: handle %0d, expected %0d", handle, expected_handle));
    if (header_info[handle].exception != EXC_NONE) begin
      check(kind == 0, $sformatf("exception header %0d looked up", handle));
      return;
    end
    victim = model_lookup(header_info[handle].flow, evict);
    if (victim < 0) begin
      model_hits++;
      check(kind == 0 || kind == 2, $sformatf(
            "handle %0d flow %0d: model hit, DUT miss", handle, header_info[handle].flow));
    end else begin
      model_misses++;
      if (evict) begin
        model_evicts++;
      end
      check(kind == 1, $sformatf(
            "handle %0d flow %0d: model miss at way %0d, DUT kind %0d",
            handle,
            header_info[handle].flow,
            victim,
            kind
            ));
      check(set == flow_set[header_info[handle].flow], "alloc set differs from the flow's set");
      check(way == CACHE_WAY_WIDTH'(victim), $sformatf(
            "handle %0d: victim way %0d, model %0d", handle, way, victim));
    end
  endtask

  task automatic dump_state();
    for (int unsigned handle = 0; handle < (1 << HANDLE_WIDTH); handle++) begin
      if (header_info[handle].outstanding) begin
        $display("outstanding handle %0d flow %0d set %0d exception %0d", handle,
                 header_info[handle].flow, flow_set[header_info[handle].flow],
                 header_info[handle].exception);
      end
    end
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      if (entries[entry].busy) begin
        $display("entry %0d flow %0d set %0d way %0d searched %0b ordered %0b drained %0b", entry,
                 entries[entry].flow, entries[entry].set, entries[entry].way,
                 entries[entry].searched, entries[entry].ordered, entries[entry].drained,
                 " landed %0b chain %0d seq %0d", entries[entry].fill_landed,
                 entries[entry].chain.size(), entries[entry].seq);
      end
    end
    $display("pool %0d fills queued %0d pipe done %0d", pool_used, fill_q.size(),
             arb_tracker_pipe_done);
  endtask

  // MAIN CLOCKED PROCESS
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      parser_valid_s7          <= 1'b0;
      tracker_arb_valid        <= 1'b0;
      tracker_cache_fill_valid <= 1'b0;
      search_cache_act_starve  <= 1'b0;
      pending_alloc = 1'b0;
      pending_merge = 1'b0;
      tracker_drive_outputs();
      // The inputs driven by this testbench are quiet from the second reset cycle on.
      if (reset_cycles != 0) begin
        check(
            !res_valid && !cache_arb_valid_s10 && !pipe_hold && !cache_tracker_alloc_valid_d
              && !cache_tracker_merge_valid_d && !cache_tracker_fill_ready
              && !cache_tracker_free_valid,
            "unit active during reset");
      end
      reset_cycles++;
    end else begin
      reset_cycles = 0;

      // D events of the previous cycle, aligned with the S10 register
      if (pending_alloc) begin
        d_event(pending_handle, 1, pending_set, pending_way);
      end else if (pending_merge) begin
        d_event(pending_handle, 2, '0, '0);
      end else if (cache_arb_valid_s10) begin
        d_event(cache_arb_result_s10.handle, 0, '0, '0);
      end
      check(!(cache_arb_valid_s10 && (pending_alloc || pending_merge)),
            "two headers passed D in one cycle");
      pending_alloc  = cache_tracker_alloc_valid_d;
      pending_merge  = cache_tracker_merge_valid_d;
      pending_handle = cache_tracker_handle_d;
      pending_set    = cache_tracker_alloc_set_d;
      pending_way    = cache_tracker_alloc_way_d;

      // Events
      dut_hits += int'(cache_event_hit);
      dut_merges += int'(cache_event_merge);
      dut_misses += int'(cache_event_miss);
      dut_fills += int'(cache_event_fill);
      dut_evicts += int'(cache_event_evict);
      if (latency_mode && pipe_hold) begin
        dut_stall_cycles++;
      end

      // Result port
      if (res_valid && res_ready) begin
        automatic logic [HANDLE_WIDTH-1:0] handle = res_result.handle;
        automatic header_info_t info = header_info[handle];
        check(info.outstanding, $sformatf("result for handle %0d not outstanding", handle));
        check(res_result.exception == info.exception, "exception code differs");
        if (info.exception != EXC_NONE) begin
          check(res_result.action == ExceptionAction, "exception result action");
          check(res_result.queue == '0, "exception result queue");
        end else begin
          check(res_result.action == expected_action(info.flow), $sformatf(
                "handle %0d flow %0d: action %h, expected %h",
                handle,
                info.flow,
                res_result.action,
                expected_action(
                    info.flow
                )
                ));
          check(res_result.queue == queue_of_handle(handle), "result queue");
          check(flow_order[info.flow].size() != 0 && flow_order[info.flow][0] == handle, $sformatf(
                "flow %0d order: handle %0d left early", info.flow, handle));
          void'(flow_order[info.flow].pop_front());
        end
        if (info.check_latency) begin
          // With res_ready held high a result is valid for exactly one cycle.
          if (cycle - 1 - info.s7_cycle > latency_max) begin
            latency_max = cycle - 1 - info.s7_cycle;
          end
          check(cycle - 1 == info.s7_cycle + 4, $sformatf(
                "handle %0d: res_valid %0d cycles after S7", handle, cycle - 1 - info.s7_cycle));
        end
        header_info[handle].outstanding = 1'b0;
        outstanding_count--;
        last_progress_cycle = cycle;
      end

      // Action RAM stand-in, data in the cycle after the read
      if (cache_search_act_read_d) search_arb_act_data <= action_of_index(cache_search_act_index_d);
      else search_arb_act_data <= ACTION_WIDTH'($urandom());
      if (search_cache_act_starve && cache_search_act_read_d) begin
        starve_run++;
        check(starve_run < 3, "action RAM starve ignored");
      end else begin
        starve_run = 0;
      end
      search_cache_act_starve <= ($urandom() % 100) < starve_percent;

      // Tracker: released result handshake
      if (tracker_arb_valid && arb_tracker_ready) begin
        void'(entries[presenting].chain.pop_front());
        pool_used--;
        presenting = -1;
      end

      // Tracker: alloc and merge
      if (cache_tracker_alloc_valid_d) begin
        automatic int unsigned entry = cache_tracker_alloc_entry_d;
        automatic int unsigned flow = cache_search_req_key_d.vni;
        check(tracker_cache_entry_avail && entry == tracker_cache_free_entry,
              "alloc of an entry that was not offered");
        check(!entries[entry].busy, "alloc of a busy entry");
        check(cache_search_req_valid_d && cache_search_req_entry_d == cache_tracker_alloc_entry_d,
              "alloc without its search request");
        check(cache_search_req_key_d == flow_key[flow], "search key differs from the flow key");
        check(cache_tracker_queue_d == queue_of_handle(cache_tracker_handle_d), "alloc queue");
        check(pool_used < PoolSlots, "alloc with a full pool");
        entries[entry].busy = 1'b1;
        entries[entry].flow = flow;
        entries[entry].set = cache_tracker_alloc_set_d;
        entries[entry].way = cache_tracker_alloc_way_d;
        entries[entry].seq = cache_tracker_alloc_seq_d;
        entries[entry].ordered = 1'b0;
        entries[entry].searched = 1'b0;
        entries[entry].search_done_cycle = cycle + search_delay_min
            + ($urandom() % (search_delay_max - search_delay_min + 1));
        entries[entry].drained = 1'b0;
        entries[entry].fill_queued = 1'b0;
        entries[entry].fill_landed = 1'b0;
        entries[entry].epoch = cache_tracker_alloc_epoch_d;
        check(cache_tracker_alloc_epoch_d == header_epoch, "alloc epoch differs from the header's");
        entries[entry].chain.delete();
        entries[entry].chain.push_back(cache_tracker_handle_d);
        pool_used++;
        if (conflict_set >= 0 && cache_tracker_alloc_set_d == CACHE_SET_WIDTH'(conflict_set)
            && last_alloc_cycle + 1 == cycle && last_alloc_set == cache_tracker_alloc_set_d) begin
          back_to_back_misses++;
        end
        last_alloc_cycle = cycle;
        last_alloc_set   = cache_tracker_alloc_set_d;
      end else begin
        check(!cache_search_req_valid_d, "search request without alloc");
      end
      if (cache_tracker_merge_valid_d) begin
        automatic int unsigned entry = cache_tracker_merge_entry_d;
        check(entries[entry].busy && !entries[entry].drained, $sformatf(
              "merge into entry %0d that is free or drained", entry));
        check(header_info[cache_tracker_handle_d].flow == entries[entry].flow,
              "merge into another flow's entry");
        check(cache_tracker_queue_d == queue_of_handle(cache_tracker_handle_d), "merge queue");
        check(pool_used < PoolSlots, "merge with a full pool");
        entries[entry].chain.push_back(cache_tracker_handle_d);
        pool_used++;
      end

      // Resource exhaustion coverage
      no_entry_cycles += int'(!tracker_cache_entry_avail);
      no_slot_cycles += int'(tracker_cache_pool_free == '0);
      arb_full_cycles += int'(arb_cache_full);
      hold_cycles += int'(pipe_hold);

      // Forced slot coverage. The install age is read from inside the cache for coverage only.
      if (tracker_cache_fill_valid && !cache_tracker_fill_ready) begin
        fill_wait++;
      end else begin
        if (tracker_cache_fill_valid && fill_wait >= MAINT_FORCE_AGE) begin
          fill_forced_seen++;
        end
        fill_wait = 0;
      end
      if (u_cache.u_maint.maint_install_write
          && u_cache.u_maint.age_q[0] >= INSTALL_AGE_WIDTH'(INSTALL_FORCE_AGE)) begin
        install_forced_seen++;
      end

      // Tracker: fill handshake and release
      if (tracker_cache_fill_valid && cache_tracker_fill_ready) begin
        automatic int unsigned entry = fill_q.pop_front();
        entries[entry].fill_landed = 1'b1;
        // A pre-update fill during an update is written exactly when it is not stale.
        if (update_cache_pending_valid && (entries[entry].epoch != update_epoch)) begin
          automatic bit stale = flow_stale(entries[entry].flow);
          check(u_cache.maint_fill_drop == stale && u_cache.maint_fill_write == !stale, $sformatf(
                "pre-update fill of flow %0d: drop %0b write %0b, stale %0b",
                entries[entry].flow,
                u_cache.maint_fill_drop,
                u_cache.maint_fill_write,
                stale
                ));
          dropped_fills += int'(stale);
        end else begin
          check(u_cache.maint_fill_write && !u_cache.maint_fill_drop,
                "fill outside the staleness test not written");
        end
      end
      if (cache_tracker_free_valid) begin
        automatic int unsigned entry = cache_tracker_free_entry;
        check(entries[entry].busy && entries[entry].fill_landed, $sformatf(
              "free of entry %0d before its fill", entry));
        entries[entry].busy = 1'b0;
        // A freed entry's stored result is scrambled so that a late use of it shows.
        entries[entry].rule = cal_rule_ref_t'($urandom());
      end

      // Tracker: searches, ordering, fill requests
      entries_busy_in_conflict_set = 0;
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (entries[entry].busy) begin
          if (!entries[entry].searched && cycle >= entries[entry].search_done_cycle) begin
            entries[entry].searched = 1'b1;
            entries[entry].rule     = flow_rule[entries[entry].flow];
            entries[entry].action   = expected_action(entries[entry].flow);
          end
          if (!entries[entry].ordered
              && ((arb_tracker_pipe_done - entries[entry].seq) & 8'h80) == 0) begin
            entries[entry].ordered = 1'b1;
          end
          if (!entries[entry].ordered && entries[entry].searched
              && entries[entry].chain.size() != 0) begin
            order_holds++;
          end
          // The fill is requested when the chain is empty and nothing merged this cycle.
          if (entries[entry].searched && !entries[entry].drained
              && entries[entry].chain.size() == 0 && presenting != int'(entry)
              && !(cache_tracker_merge_valid_d && cache_tracker_merge_entry_d == entry)) begin
            entries[entry].drained = 1'b1;
            fill_q.push_back(entry);
          end
          if (conflict_set >= 0 && entries[entry].set == CACHE_SET_WIDTH'(conflict_set)
              && !entries[entry].fill_landed) begin
            entries_busy_in_conflict_set++;
          end
        end
      end
      if (entries_busy_in_conflict_set == CACHE_WAYS) begin
        all_pending_seen++;
      end

      // Tracker: present a released result, holding it until it is taken
      if (presenting < 0) begin
        for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
          if (presenting < 0 && entries[entry].busy && entries[entry].searched
              && entries[entry].ordered && entries[entry].chain.size() != 0) begin
            presenting = entry;
          end
        end
      end
      if (presenting >= 0) begin
        tracker_arb_valid            <= 1'b1;
        tracker_arb_result.handle    <= entries[presenting].chain[0];
        tracker_arb_result.action    <= entries[presenting].action;
        tracker_arb_result.queue     <= queue_of_handle(entries[presenting].chain[0]);
        tracker_arb_result.exception <= EXC_NONE;
      end else begin
        tracker_arb_valid <= 1'b0;
      end

      // Tracker: fill request port
      if (fill_q.size() != 0) begin
        automatic int unsigned entry = fill_q[0];
        tracker_cache_fill_valid  <= 1'b1;
        tracker_cache_fill_entry  <= MISS_ID_WIDTH'(entry);
        tracker_cache_fill_set    <= entries[entry].set;
        tracker_cache_fill_way    <= entries[entry].way;
        tracker_cache_fill_result <= entries[entry].rule;
      end else begin
        tracker_cache_fill_valid <= 1'b0;
      end
      tracker_drive_outputs();

      // Result sink
      res_ready <= ($urandom() % 100) < ready_percent;

      // S7 register and the queue registers of the hash from S7 to S9
      if (!pipe_hold) begin
        automatic bit offer = stim_q.size() != 0;
        hash_queue_s9 <= hash_queue_s8;
        hash_queue_s8 <= hash_queue_s7;
        if (offer) offer = ($urandom() % 100) >= gap_percent;
        if (offer && !header_info[next_handle].outstanding) begin
          automatic stim_t stim = stim_q.pop_front();
          automatic logic [HANDLE_WIDTH-1:0] handle = HANDLE_WIDTH'(next_handle);
          next_handle                       = (next_handle + 1) % (1 << HANDLE_WIDTH);
          header_info[handle].flow          = stim.flow;
          header_info[handle].exception     = stim.exception;
          header_info[handle].s7_cycle      = cycle;
          header_info[handle].outstanding   = 1'b1;
          header_info[handle].check_latency = latency_mode;
          outstanding_count++;
          if (stim.exception == EXC_NONE) begin
            flow_order[stim.flow].push_back(handle);
          end
          d_order.push_back(handle);
          parser_valid_s7            <= 1'b1;
          parser_result_s7           <= '0;
          parser_result_s7.key       <= flow_key[stim.flow];
          parser_result_s7.exception <= stim.exception;
          parser_sideband_s7         <= '0;
          parser_sideband_s7.handle  <= handle;
          parser_sideband_s7.epoch   <= header_epoch;
          hash_cache_set_s7          <= flow_set[stim.flow];
          hash_queue_s7              <= queue_of_handle(handle);
        end else begin
          parser_valid_s7   <= 1'b0;
          parser_result_s7  <= '0;
          hash_cache_set_s7 <= CACHE_SET_WIDTH'($urandom());
          hash_queue_s7     <= QUEUE_WIDTH'($urandom());
        end
      end

      if (outstanding_count == 0) begin
        last_progress_cycle = cycle;
      end
      if (cycle - last_progress_cycle > WatchdogCycles) begin
        dump_state();
        $fatal(1, "ERROR watchdog: no result for %0d cycles, %0d outstanding", WatchdogCycles,
               outstanding_count);
      end
    end
  end

  // PHASES
  task automatic wait_drained();
    int unsigned quiet = 0;
    while (quiet < 16) begin
      @(posedge clk);
      if (stim_q.size() == 0 && outstanding_count == 0 && cache_empty && arb_empty
          && pool_used == 0 && fill_q.size() == 0 && !tracker_arb_valid) begin
        bit busy = 1'b0;
        for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
          busy |= entries[entry].busy;
        end
        quiet = busy ? 0 : quiet + 1;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic send(input int unsigned flow, input cal_exc_e exception = EXC_NONE);
    stim_t stim;
    stim.flow      = flow;
    stim.exception = exception;
    stim_q.push_back(stim);
  endtask

  task automatic wait_sent();
    while (stim_q.size() != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic check_counts(input string label);
    check(dut_hits == model_hits, $sformatf("%s: HIT %0d, model %0d", label, dut_hits, model_hits));
    check(dut_misses == model_misses, $sformatf(
          "%s: MISS %0d, model %0d", label, dut_misses, model_misses));
    check(dut_evicts == model_evicts, $sformatf(
          "%s: EVICT %0d, model %0d", label, dut_evicts, model_evicts));
    check(dut_fills + dropped_fills == model_misses, $sformatf(
          "%s: FILL %0d and %0d dropped after drain, MISS %0d",
          label,
          dut_fills,
          dropped_fills,
          model_misses
          ));
    check(dut_merges <= dut_hits, "MERGE above HIT");
    $display("%s: hits %0d merges %0d misses %0d evicts %0d fills %0d", label, dut_hits,
             dut_merges, dut_misses, dut_evicts, dut_fills);
  endtask

  // Random traffic from a small pool, bursts of one flow for merges, exceptions mixed in
  task automatic run_random(input int unsigned headers, input int unsigned first_flow = 0,
                            input int unsigned flows = 0, input int unsigned repeat_percent = 30);
    int unsigned last_flow = first_flow;
    int unsigned span = (flows == 0) ? flow_count - first_flow : flows;
    for (int unsigned count = 0; count < headers; count++) begin
      int unsigned flow = last_flow;
      cal_exc_e exception = EXC_NONE;
      if ($urandom() % 100 >= repeat_percent) flow = first_flow + $urandom() % span;
      if ($urandom() % 100 < 4) exception = cal_exc_e'(1 + $urandom() % 5);
      send(flow, exception);
      last_flow = flow;
      if (stim_q.size() > 64) begin
        while (stim_q.size() > 16) @(posedge clk);
      end
    end
    wait_sent();
  endtask

  task automatic test_random();
    make_flows(40, 10, 6, 64);
    make_flows(24, 0, CACHE_SETS, 1);
    gap_percent      = 20;
    ready_percent    = 70;
    starve_percent   = 3;
    search_delay_min = 1;
    search_delay_max = 80;
    run_random(random_headers);
    wait_drained();
    check_counts("random");

    // A flush clears the cache, the model follows
    @(posedge clk);
    hash_cache_flush = 1'b1;
    @(posedge clk);
    hash_cache_flush = 1'b0;
    model_clear();
    ready_percent    = 40;
    search_delay_max = 20;
    run_random(random_headers / 2);
    wait_drained();
    check_counts("random after flush");
    $display("MEASURE cache_random_no_entry_cycles %0d", no_entry_cycles);
    $display("MEASURE cache_random_no_pool_slot_cycles %0d", no_slot_cycles);
    $display("MEASURE cache_random_arb_full_cycles %0d", arb_full_cycles);
    $display("MEASURE cache_random_hold_cycles %0d of %0d", hold_cycles, cycle);
  endtask

  task automatic test_allhit();
    // Two flows in each of 64 sets, warmed one at a time
    make_flows(128, 0, 64, 1);
    for (int unsigned flow = 0; flow < flow_count; flow ++) begin
      flow_set[flow] = CACHE_SET_WIDTH'(flow % 64);
    end
    gap_percent      = 0;
    ready_percent    = 100;
    starve_percent   = 0;
    search_delay_min = 1;
    search_delay_max = 30;
    for (int unsigned flow = 0; flow < flow_count; flow ++) begin
      send(flow);
    end
    wait_sent();
    wait_drained();
    latency_mode = 1'b1;
    for (int unsigned count = 0; count < 4000; count++) begin
      send($urandom() % flow_count);
      if (stim_q.size() > 64) begin
        while (stim_q.size() > 16) @(posedge clk);
      end
    end
    wait_sent();
    wait_drained();
    latency_mode = 1'b0;
    check(dut_stall_cycles == 0, $sformatf("all-hit stream held %0d cycles", dut_stall_cycles));
    check(dut_misses == 128, "all-hit stream missed");
    $display("MEASURE cache_allhit_stall_cycles %0d", dut_stall_cycles);
    $display("MEASURE cache_hit_latency_s7_to_res_valid %0d", latency_max);
    check_counts("allhit");
  endtask

  task automatic test_set_conflict();
    // Twelve flows in one set, two in the set next to it in the same bank
    conflict_set = 37;
    make_flows(12, 37, 1, 1);
    make_flows(2, 39, 1, 1);
    gap_percent      = 0;
    ready_percent    = 80;
    starve_percent   = 0;

    // Back-to-back misses with long searches, so four ways pend and the fifth header waits
    search_delay_min = 150;
    search_delay_max = 200;
    for (int unsigned round = 0; round < 6; round++) begin
      for (int unsigned flow = 0; flow < 6; flow ++) begin
        send((round * 5 + flow) % 12);
      end
      send(12 + round % 2);
      wait_sent();
    end
    wait_drained();
    check_counts("set conflict, four pending");
    check(all_pending_seen > 0, "four pending fills in one set never seen");
    check(back_to_back_misses > 0, "no back-to-back misses to one set");

    // Packets of one flow around its fill, with evictions between
    search_delay_min = 1;
    search_delay_max = 40;
    gap_percent      = 30;
    ready_percent    = 50;
    for (int unsigned round = 0; round < 40; round++) begin
      int unsigned flow = $urandom() % 12;
      for (int unsigned count = 0; count < 20 + $urandom() % 40; count++) begin
        int unsigned pick = flow;
        if ($urandom() % 100 >= 85) pick = $urandom() % 14;
        send(pick);
      end
      wait_sent();
    end
    wait_drained();
    check_counts("set conflict, around fills");
    $display("MEASURE cache_conflict_all_pending_cycles %0d", all_pending_seen);
    $display("MEASURE cache_conflict_back_to_back_misses %0d", back_to_back_misses);
  endtask

  task automatic test_fill_all();
    // Four flows in every set fill all 2,048 ways, a second pass hits every one, a third pass
    // of one new flow per set evicts
    make_flows(CACHE_SETS * CACHE_WAYS + CACHE_SETS, 0, 1, 1);
    for (int unsigned flow = 0; flow < flow_count; flow ++) begin
      flow_set[flow] = CACHE_SET_WIDTH'(flow % CACHE_SETS);
    end
    gap_percent      = 5;
    ready_percent    = 60;
    starve_percent   = 1;
    search_delay_min = 1;
    search_delay_max = 60;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned flow = 0; flow < CACHE_SETS * CACHE_WAYS; flow ++) begin
        send(flow);
        if (stim_q.size() > 64) begin
          while (stim_q.size() > 16) @(posedge clk);
        end
      end
      wait_sent();
      wait_drained();
    end
    check(dut_misses == CACHE_SETS * CACHE_WAYS, "first pass did not fill every way once");
    check(dut_hits == CACHE_SETS * CACHE_WAYS, "second pass did not hit every way");
    for (int unsigned flow = CACHE_SETS * CACHE_WAYS; flow < flow_count; flow ++) begin
      send(flow);
    end
    wait_sent();
    wait_drained();
    check(dut_evicts == CACHE_SETS, "third pass did not evict once per set");
    check_counts("fill all ways");
  endtask

  // A pipeline result of flow F waits in the arbiter FIFO while F is evicted and misses
  // again. The released result of that miss must not overtake it.
  task automatic test_arb_order();
    gap_percent      = 0;
    starve_percent   = 0;
    search_delay_min = 1;
    search_delay_max = 3;
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned base = flow_count;
      make_flows(5, 100 + round * 3, 1, 1);
      ready_percent = 100;
      // Ways 0 to 3 hold F, A, B, C and the tree is back to zero
      for (int unsigned flow = 0; flow < 4; flow ++) begin
        send(base + flow);
      end
      wait_sent();
      wait_drained();
      // The port holds an exception, so F, A and B queue. The tree then points at F, the
      // new flow evicts F and F misses onto C's way.
      ready_percent = 0;
      repeat (4) @(posedge clk);
      send(base, EXC_BAD_IP);
      send(base);
      send(base + 1);
      send(base + 2);
      send(base + 4);
      send(base);
      wait_sent();
      repeat (60) @(posedge clk);
      ready_percent = 100;
      wait_drained();
    end
    check_counts("arbiter order");
    check(order_holds > 0, "no released result was held behind a queued pipeline result");
    $display("MEASURE cache_arb_order_hold_cycles %0d", order_holds);
  endtask

  // Lookups keep the even bank busy, so an install and a fill there need forced slots
  task automatic test_forced_slots();
    make_flows(32, 0, 64, 2);
    gap_percent      = 0;
    ready_percent    = 100;
    starve_percent   = 0;
    search_delay_min = 5;
    search_delay_max = 10;
    for (int unsigned flow = 0; flow < 16; flow ++) begin
      send(flow);
    end
    wait_sent();
    wait_drained();
    for (int unsigned round = 0; round < 16; round++) begin
      send(16 + round);
      for (int unsigned count = 0; count < 200; count++) begin
        send($urandom() % 16);
      end
      wait_sent();
    end
    wait_drained();
    check_counts("forced slots");
    check(install_forced_seen > 0, "no install took a forced slot");
    check(fill_forced_seen > 0, "no fill took a forced slot");
    $display("MEASURE cache_forced_install_slots %0d", install_forced_seen);
    $display("MEASURE cache_forced_fill_slots %0d", fill_forced_seen);
  endtask

  // Slow searches over many sets use up the tracker entries and the pool
  task automatic test_pressure();
    make_flows(1500, 0, CACHE_SETS, 1);
    make_flows(24, 0, CACHE_SETS, 1);
    gap_percent      = 0;
    ready_percent    = 50;
    starve_percent   = 2;
    search_delay_min = 100;
    search_delay_max = 300;
    run_random(random_headers, 0, 1500);
    wait_drained();
    // Long chains on a few flows with a slow port fill the pool
    ready_percent = 20;
    run_random(random_headers / 4, 1500, 24, 90);
    wait_drained();
    check_counts("pressure");
    check(no_entry_cycles > 0, "tracker entries never ran out");
    check(no_slot_cycles > 0, "pool slots never ran out");
    $display("MEASURE cache_pressure_no_entry_cycles %0d", no_entry_cycles);
    $display("MEASURE cache_pressure_no_pool_slot_cycles %0d", no_slot_cycles);
  endtask

  // Reset in mid-traffic drops every header in flight, then traffic starts again
  // Rule updates without post-update traffic: misses whose searches straddle the update
  // point, hits on unaffected flows while the scrub runs, then every flow again after commit.
  task automatic test_scrub();
    int unsigned rounds;
    int unsigned scrub_cycles;
    int unsigned scrub_max;
    int unsigned safe_flows[$];
    make_flows(600, 0, CACHE_SETS, 1);
    for (int unsigned flow = 0; flow < flow_count; flow ++) begin
      if (flow % 3 == 0) begin
        flow_rule[flow].no_match = 1'b0;
        flow_rule[flow].index    = RULE_INDEX_WIDTH'(77 + flow % 2);
      end
    end
    gap_percent      = 10;
    ready_percent    = 90;
    starve_percent   = 2;
    search_delay_min = 1;
    search_delay_max = 40;
    scrub_max        = 0;
    run_random(3000, 0, 400, 10);
    wait_drained();
    check_counts("scrub warm");
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 6;
    end
    for (int unsigned round = 0; round < rounds; round++) begin
      cal_key_t mask;
      // Pending rule: alternately a delete of index 77 or 78 and an insert on one key bit
      mask = '0;
      mask.src_addr[round%32] = 1'b1;
      mask.vni[0] = round[1];

      // Misses of new flows whose searches end after the update point
      search_delay_min = 30;
      search_delay_max = 300;
      for (int unsigned count = 0; count < 24; count++) begin
        send(400 + (round * 24 + count) % 200);
      end
      wait_sent();
      while (d_order.size() != 0) @(posedge clk);
      repeat (2) @(posedge clk);

      // Driven after the edge, so every input changes together for the next edge.
      update_epoch                <= !update_epoch;
      update_cache_pending_valid  <= 1'b1;
      update_cache_pending_insert <= round[0];
      update_cache_pending_index  <= RULE_INDEX_WIDTH'(77 + round[1]);
      update_cache_pending_mask   <= mask;
      update_cache_pending_value  <= mask;
      update_cache_scrub_start    <= 1'b1;
      @(posedge clk);
      update_cache_scrub_start <= 1'b0;
      // The done flag falls at this edge, so it is polled from the next one.
      @(posedge clk);
      scrub_cycles = 2;

      // Hits on flows that the model holds and the rule leaves alone keep the banks busy.
      safe_flows.delete();
      for (int unsigned set = 0; set < CACHE_SETS; set++) begin
        for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
          if (model_valid[set][way] && !flow_stale(
                  model_flow[set][way]
              ) && model_flow[set][way] < 400) begin
            safe_flows.push_back(model_flow[set][way]);
          end
        end
      end
      search_delay_min = 1;
      search_delay_max = 40;
      while (!cache_update_scrub_done) begin
        if (stim_q.size() < 8 && safe_flows.size() != 0) begin
          send(safe_flows[$urandom()%safe_flows.size()]);
        end
        @(posedge clk);
        scrub_cycles++;
      end
      wait_drained();
      if (scrub_cycles > scrub_max) begin
        scrub_max = scrub_cycles;
      end

      // Commit
      update_cache_pending_valid <= 1'b0;
      model_commit();
      header_epoch = update_epoch;
      run_random(1500, 0, 600, 10);
      wait_drained();
      check_counts($sformatf("scrub round %0d", round));
    end
    check(dropped_fills != 0, "no pre-update fill was dropped");
    $display("MEASURE cache_scrub_dropped_fills %0d", dropped_fills);
    $display("MEASURE cache_scrub_cycles_max %0d", scrub_max);
  endtask

  task automatic test_reset();
    make_flows(40, 10, 6, 64);
    make_flows(24, 0, CACHE_SETS, 1);
    gap_percent      = 10;
    ready_percent    = 60;
    starve_percent   = 3;
    search_delay_min = 1;
    search_delay_max = 60;
    for (int unsigned round = 0; round < 6; round++) begin
      for (int unsigned count = 0; count < 3000; count++) begin
        send($urandom() % flow_count);
      end
      repeat (200 + $urandom() % 1300) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      stim_q.delete();
      for (int unsigned handle = 0; handle < (1 << HANDLE_WIDTH); handle++) begin
        header_info[handle].outstanding = 1'b0;
      end
      outstanding_count = 0;
      for (int unsigned flow = 0; flow < flow_count; flow ++) begin
        flow_order[flow].delete();
      end
      d_order.delete();
      model_clear();
      model_hits   = 0;
      model_misses = 0;
      model_evicts = 0;
      dut_hits     = 0;
      dut_merges   = 0;
      dut_misses   = 0;
      dut_fills    = 0;
      dut_evicts   = 0;
      tracker_reset();
      @(negedge clk);
      rst_n = 1'b1;
      run_random(2000);
      wait_drained();
      check_counts("after reset");
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("headers=%d", random_headers)) begin
      random_headers = 3000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n                       = 1'b0;
    cycle                       = 0;
    checks                      = 0;
    flow_count                  = 0;
    next_handle                 = 0;
    outstanding_count           = 0;
    latency_mode                = 1'b0;
    latency_max                 = 0;
    order_holds                 = 0;
    back_to_back_misses         = 0;
    all_pending_seen            = 0;
    fill_wait                   = 0;
    fill_forced_seen            = 0;
    install_forced_seen         = 0;
    no_entry_cycles             = 0;
    no_slot_cycles              = 0;
    arb_full_cycles             = 0;
    hold_cycles                 = 0;
    reset_cycles                = 0;
    conflict_set                = -1;
    hash_cache_flush            = 1'b0;
    dropped_fills               = 0;
    header_epoch                = 1'b0;
    update_epoch                = 1'b0;
    update_cache_pending_valid  = 1'b0;
    update_cache_pending_insert = 1'b0;
    update_cache_pending_value  = '0;
    update_cache_pending_mask   = '0;
    update_cache_pending_index  = '0;
    update_cache_scrub_start    = 1'b0;
    res_ready                   = 1'b0;
    gap_percent                 = 0;
    ready_percent               = 100;
    starve_percent              = 0;
    search_delay_min            = 1;
    search_delay_max            = 10;
    last_progress_cycle         = 0;
    for (int unsigned handle = 0; handle < (1 << HANDLE_WIDTH); handle++) begin
      header_info[handle].outstanding = 1'b0;
    end
    cfg                  = '0;
    cfg.default_action   = DefaultAction;
    cfg.exception_action = ExceptionAction;
    model_clear();
    tracker_reset();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "random":       test_random();
      "allhit":       test_allhit();
      "set_conflict": test_set_conflict();
      "fill_all":     test_fill_all();
      "arb_order":    test_arb_order();
      "forced_slots": test_forced_slots();
      "pressure":     test_pressure();
      "reset":        test_reset();
      "scrub":        test_scrub();
      default:        $fatal(1, "ERROR unknown test %s", test_name);
    endcase

    check(outstanding_count == 0, "results missing at the end");
    check(d_order.size() == 0, "headers that never passed D");
    $display("RESULT PASS checks=%0d", checks);
    $finish;
  end

endmodule
