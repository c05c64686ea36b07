// Unit testbench of the rule search and update controller against a linear priority search.
module tb_search;

  import cal_pkg::*;
  import cal_search_pkg::*;

  // TEST CONTROL
  localparam int unsigned WatchdogCycles = 10_000_000;
  localparam int unsigned RequestTimeout = 20_000;
  localparam int unsigned PrepareLimit = 31;
  localparam int unsigned InitLimit = NUM_RULES + 8;

  string                                                       test_name;
  int unsigned                                                 seed;
  longint unsigned                                             cycle;
  longint unsigned                                             checks;

  // DUT PORTS
  logic                                                        clk;
  logic                                                        rst_n;
  logic                                                        cache_search_req_valid_d;
  logic            [   MISS_ID_WIDTH-1:0]                      cache_search_req_entry_d;
  cal_key_t                                                    cache_search_req_key_d;
  logic                                                        cache_search_req_epoch_d;
  logic                                                        search_tracker_resp_valid;
  logic            [   MISS_ID_WIDTH-1:0]                      search_tracker_resp_entry;
  cal_rule_ref_t                                               search_tracker_resp_result;
  logic            [    ACTION_WIDTH-1:0]                      search_tracker_resp_action;
  logic                                                        cache_search_act_read_d;
  logic            [RULE_INDEX_WIDTH-1:0]                      cache_search_act_index_d;
  logic            [    ACTION_WIDTH-1:0]                      search_arb_act_data;
  logic                                                        search_cache_act_starve;
  logic                                                        search_init_done;
  logic                                                        search_idle;
  logic                                                        search_event_search;
  logic                                                        search_event_probe;
  cal_rule_cmd_t                                               regs_update_cmd;
  logic                                                        regs_update_cmd_valid;
  logic                                                        update_regs_done;
  cal_status_e                                                 update_regs_status;
  logic                                                        update_busy;
  logic                                                        update_epoch;
  logic            [                31:0]                      update_cycles;
  logic            [                 7:0]                      parser_valid_stages;
  logic            [                 7:0]                      parser_epoch_stages;
  logic            [                 2:0]                      cache_valid_stages;
  logic            [                 2:0]                      cache_epoch_stages;
  logic                                                        update_cache_pending_valid;
  logic                                                        update_cache_pending_insert;
  cal_key_t                                                    update_cache_pending_value;
  cal_key_t                                                    update_cache_pending_mask;
  logic            [RULE_INDEX_WIDTH-1:0]                      update_cache_pending_index;
  logic                                                        update_cache_scrub_start;
  logic                                                        cache_update_scrub_done;
  int unsigned                                                 scrub_countdown;

  logic                                                        update_search_patch_valid;
  logic                                                        update_search_patch_insert;
  cal_store_slot_t                                             update_search_patch_slot;
  logic                                                        update_search_hold;
  logic                                                        update_search_generation;
  logic                                                        update_search_mask_read;
  logic            [     GROUP_WIDTH-1:0]                      update_search_mask_read_group;
  logic                                                        update_search_mask_write;
  logic            [     GROUP_WIDTH-1:0]                      update_search_mask_write_group;
  cal_key_t                                                    update_search_mask_write_data;
  logic            [     STORE_BANKS-1:0]                      update_search_bank_enable;
  logic            [     STORE_BANKS-1:0]                      update_search_bank_write;
  logic            [     STORE_BANKS-1:0][STORE_ROW_WIDTH-1:0] update_search_bank_row;
  cal_store_row_t  [     STORE_BANKS-1:0]                      update_search_bank_wdata;
  logic                                                        update_search_act_valid;
  logic                                                        update_search_act_write;
  logic            [RULE_INDEX_WIDTH-1:0]                      update_search_act_index;
  cal_act_entry_t                                              update_search_act_wdata;
  logic                                                        update_search_group_valid;
  logic                                                        update_search_group_insert;
  logic            [     GROUP_WIDTH-1:0]                      update_search_group_id;
  logic            [  PRIORITY_WIDTH-1:0]                      update_search_group_priority;
  cal_key_t                                                    search_update_mask_rdata;
  cal_store_row_t  [     STORE_BANKS-1:0]                      search_update_bank_rdata;
  logic                                                        search_update_act_grant;
  cal_act_entry_t                                              search_update_act_rdata;
  logic            [      NUM_GROUPS-1:0]                      search_update_group_nonempty;
  logic                                                        search_update_group_busy;
  logic            [                 1:0]                      search_update_epoch_busy;
  logic            [                 1:0]                      search_update_generation_busy;

  cal_rule_search u_rule_search (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .cache_search_req_valid_d      (cache_search_req_valid_d),
      .cache_search_req_entry_d      (cache_search_req_entry_d),
      .cache_search_req_key_d        (cache_search_req_key_d),
      .cache_search_req_epoch_d      (cache_search_req_epoch_d),
      .search_tracker_resp_valid     (search_tracker_resp_valid),
      .search_tracker_resp_entry     (search_tracker_resp_entry),
      .search_tracker_resp_result    (search_tracker_resp_result),
      .search_tracker_resp_action    (search_tracker_resp_action),
      .cache_search_act_read_d       (cache_search_act_read_d),
      .cache_search_act_index_d      (cache_search_act_index_d),
      .search_arb_act_data           (search_arb_act_data),
      .search_cache_act_starve       (search_cache_act_starve),
      .search_init_done              (search_init_done),
      .search_idle                   (search_idle),
      .search_event_search           (search_event_search),
      .search_event_probe            (search_event_probe),
      .update_epoch                  (update_epoch),
      .update_search_patch_valid     (update_search_patch_valid),
      .update_search_patch_insert    (update_search_patch_insert),
      .update_search_patch_slot      (update_search_patch_slot),
      .update_search_hold            (update_search_hold),
      .update_search_generation      (update_search_generation),
      .update_search_mask_read       (update_search_mask_read),
      .update_search_mask_read_group (update_search_mask_read_group),
      .update_search_mask_write      (update_search_mask_write),
      .update_search_mask_write_group(update_search_mask_write_group),
      .update_search_mask_write_data (update_search_mask_write_data),
      .update_search_bank_enable     (update_search_bank_enable),
      .update_search_bank_write      (update_search_bank_write),
      .update_search_bank_row        (update_search_bank_row),
      .update_search_bank_wdata      (update_search_bank_wdata),
      .update_search_act_valid       (update_search_act_valid),
      .update_search_act_write       (update_search_act_write),
      .update_search_act_index       (update_search_act_index),
      .update_search_act_wdata       (update_search_act_wdata),
      .update_search_group_valid     (update_search_group_valid),
      .update_search_group_insert    (update_search_group_insert),
      .update_search_group_id        (update_search_group_id),
      .update_search_group_priority  (update_search_group_priority),
      .search_update_mask_rdata      (search_update_mask_rdata),
      .search_update_bank_rdata      (search_update_bank_rdata),
      .search_update_act_grant       (search_update_act_grant),
      .search_update_act_rdata       (search_update_act_rdata),
      .search_update_group_nonempty  (search_update_group_nonempty),
      .search_update_group_busy      (search_update_group_busy),
      .search_update_epoch_busy      (search_update_epoch_busy),
      .search_update_generation_busy (search_update_generation_busy)
  );

  cal_update_ctrl u_update_ctrl (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_update_cmd               (regs_update_cmd),
      .regs_update_cmd_valid         (regs_update_cmd_valid),
      .update_regs_done              (update_regs_done),
      .update_regs_status            (update_regs_status),
      .update_busy                   (update_busy),
      .update_epoch                  (update_epoch),
      .update_cycles                 (update_cycles),
      .parser_valid_stages           (parser_valid_stages),
      .parser_epoch_stages           (parser_epoch_stages),
      .cache_valid_stages            (cache_valid_stages),
      .cache_epoch_stages            (cache_epoch_stages),
      .update_cache_pending_valid    (update_cache_pending_valid),
      .update_cache_pending_insert   (update_cache_pending_insert),
      .update_cache_pending_value    (update_cache_pending_value),
      .update_cache_pending_mask     (update_cache_pending_mask),
      .update_cache_pending_index    (update_cache_pending_index),
      .update_cache_scrub_start      (update_cache_scrub_start),
      .cache_update_scrub_done       (cache_update_scrub_done),
      .tracker_update_epoch_busy     (2'b00),
      .search_init_done              (search_init_done),
      .update_search_patch_valid     (update_search_patch_valid),
      .update_search_patch_insert    (update_search_patch_insert),
      .update_search_patch_slot      (update_search_patch_slot),
      .update_search_hold            (update_search_hold),
      .update_search_generation      (update_search_generation),
      .update_search_mask_read       (update_search_mask_read),
      .update_search_mask_read_group (update_search_mask_read_group),
      .update_search_mask_write      (update_search_mask_write),
      .update_search_mask_write_group(update_search_mask_write_group),
      .update_search_mask_write_data (update_search_mask_write_data),
      .update_search_bank_enable     (update_search_bank_enable),
      .update_search_bank_write      (update_search_bank_write),
      .update_search_bank_row        (update_search_bank_row),
      .update_search_bank_wdata      (update_search_bank_wdata),
      .update_search_act_valid       (update_search_act_valid),
      .update_search_act_write       (update_search_act_write),
      .update_search_act_index       (update_search_act_index),
      .update_search_act_wdata       (update_search_act_wdata),
      .update_search_group_valid     (update_search_group_valid),
      .update_search_group_insert    (update_search_group_insert),
      .update_search_group_id        (update_search_group_id),
      .update_search_group_priority  (update_search_group_priority),
      .search_update_mask_rdata      (search_update_mask_rdata),
      .search_update_bank_rdata      (search_update_bank_rdata),
      .search_update_act_grant       (search_update_act_grant),
      .search_update_act_rdata       (search_update_act_rdata),
      .search_update_group_nonempty  (search_update_group_nonempty),
      .search_update_group_busy      (search_update_group_busy),
      .search_update_epoch_busy      (search_update_epoch_busy),
      .search_update_generation_busy (search_update_generation_busy)
  );

  // Scrub stand-in: the commit must wait about as long as a scrub of every cache set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_countdown <= 0;
    end else if (update_cache_scrub_start) begin
      scrub_countdown <= 520;
    end else if (scrub_countdown != 0) begin
      scrub_countdown <= scrub_countdown - 1;
    end
  end

  assign cache_update_scrub_done = scrub_countdown == 0;



  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // REFERENCE MODEL
  // The rule list is searched linearly: larger priority wins, then the lower index.
  typedef struct {
    bit                          found;
    logic [RULE_INDEX_WIDTH-1:0] index;
    logic [ACTION_WIDTH-1:0]     action;
  } expect_t;

  bit                               model_used    [ NUM_RULES];
  logic        [   GROUP_WIDTH-1:0] model_group   [ NUM_RULES];
  cal_key_t                         model_value   [ NUM_RULES];
  logic        [PRIORITY_WIDTH-1:0] model_priority[ NUM_RULES];
  logic        [  ACTION_WIDTH-1:0] model_action  [ NUM_RULES];
  cal_key_t                         model_mask    [NUM_GROUPS];
  int unsigned                      model_count   [NUM_GROUPS];
  int unsigned                      used_list     [         $];
  int unsigned                      used_position [ NUM_RULES];

  // An update is between its update point and its commit
  bit                               window_open;

  function automatic expect_t model_search(cal_key_t key);
    expect_t best;
    best.found  = 1'b0;
    best.index  = '0;
    best.action = '0;
    for (int unsigned index = 0; index < NUM_RULES; index++) begin
      if (model_used[index] && ((key & model_mask[model_group[index]]) == model_value[index])) begin
        if (!best.found || (model_priority[index] > model_priority[best.index])) begin
          best.found  = 1'b1;
          best.index  = RULE_INDEX_WIDTH'(index);
          best.action = model_action[index];
        end
      end
    end
    return best;
  endfunction

  function automatic bit model_duplicate(logic [GROUP_WIDTH-1:0] group, cal_key_t value);
    for (int unsigned index = 0; index < NUM_RULES; index++) begin
      if (model_used[index] && (model_group[index] == group) &&
          (model_value[index] == (value & model_mask[group]))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_add(cal_rule_cmd_t command);
    model_used[command.index]     = 1'b1;
    model_group[command.index]    = command.group;
    model_value[command.index]    = command.value & model_mask[command.group];
    model_priority[command.index] = command.priority_level;
    model_action[command.index]   = command.action;
    model_count[command.group]++;
    used_position[command.index] = used_list.size();
    used_list.push_back(command.index);
  endfunction

  // Recently deleted rules, so that keys can still aim at them after their update point
  cal_key_t deleted_keys [$];
  cal_key_t deleted_masks[$];

  function automatic void model_remove(int unsigned index);
    int unsigned position;
    int unsigned last;
    model_used[index] = 1'b0;
    model_count[model_group[index]]--;
    deleted_keys.push_back(model_value[index]);
    deleted_masks.push_back(model_mask[model_group[index]]);
    if (deleted_keys.size() > 4) begin
      void'(deleted_keys.pop_front());
      void'(deleted_masks.pop_front());
    end
    position = used_position[index];
    last = used_list[used_list.size()-1];
    used_list[position] = last;
    used_position[last] = position;
    void'(used_list.pop_back());
  endfunction

  function automatic cal_status_e model_status(cal_rule_cmd_t command);
    case (command.cmd)
      CMD_INSERT: begin
        if (model_used[command.index]) return STATUS_INDEX_USED;
        if (model_duplicate(command.group, command.value)) return STATUS_DUPLICATE;
        return STATUS_OK;
      end
      CMD_DELETE: return model_used[command.index] ? STATUS_OK : STATUS_INDEX_FREE;
      CMD_MASK: return (model_count[command.group] != 0) ? STATUS_GROUP_BUSY : STATUS_OK;
      default: return STATUS_BAD_COMMAND;
    endcase
  endfunction

  // RANDOM VALUES
  function automatic cal_key_t random_key();
    logic [11*32-1:0] bits;
    for (int unsigned word = 0; word < 11; word++) begin
      bits[word*32+:32] = $urandom();
    end
    return cal_key_t'(bits[KEY_WIDTH-1:0]);
  endfunction

  function automatic cal_key_t random_mask(int unsigned percent);
    cal_key_t mask;
    for (int unsigned position = 0; position < KEY_WIDTH; position++) begin
      mask[position] = ($urandom_range(99) < percent);
    end
    return mask;
  endfunction

  function automatic cal_key_t sparse_mask(int unsigned ones);
    cal_key_t mask;
    mask = '0;
    for (int unsigned count = 0; count < ones; count++) begin
      mask[$urandom_range(KEY_WIDTH-1)] = 1'b1;
    end
    return mask;
  endfunction

  // A key that matches the given rule, other groups permitting
  function automatic cal_key_t matching_key(int unsigned index);
    return model_value[index] | (random_key() & ~model_mask[model_group[index]]);
  endfunction

  // TRAFFIC SETTINGS
  int unsigned request_percent;  // chance of a search request per cycle
  int unsigned hit_read_percent;  // chance of a decision stage action RAM read per cycle
  int unsigned match_percent;  // requests built from a stored rule
  bit          traffic_on;
  bit          request_now;
  bit          hit_read_now;
  cal_key_t    sweep_keys                                                                [$];
  cal_key_t    focus_key;  // keys near this value, for the focus share of requests
  cal_key_t    focus_mask;
  int unsigned focus_percent;

  // OUTSTANDING SEARCHES
  typedef struct {
    bit              busy;
    cal_key_t        key;
    expect_t         expected;
    longint unsigned issued;
  } request_t;

  request_t requests[MISS_ENTRIES];
  longint unsigned requests_sent;
  longint unsigned responses_seen;
  longint unsigned requests_dropped;
  longint unsigned window_requests;
  longint unsigned search_events;
  longint unsigned probe_events;
  longint unsigned hit_reads;
  longint unsigned starve_pulses;
  int unsigned free_countdown;
  bit starve_pending;
  bit hit_check_pending;
  logic [ACTION_WIDTH-1:0] hit_check_action;
  logic [RULE_INDEX_WIDTH-1:0] hit_check_index;

  // PRE-UPDATE HEADER IN THE PARSER
  int unsigned stage_hold_cycles;  // set by a test, applied at every update point
  int unsigned stage_hold_count;
  logic stage_hold_epoch;

  // COMMAND MONITOR STATE
  bit command_pending;
  cal_rule_cmd_t command_seen;
  longint unsigned command_cycle;
  bit command_expect_busy;
  bit sequencer_expect_busy;
  int unsigned prepare_max;
  int unsigned update_cycles_max;
  longint unsigned commands_ok;
  longint unsigned commands_refused;
  longint unsigned table_full_count;
  longint unsigned init_cycle;
  bit status_seen[16];
  bit table_full_allowed;

  function automatic bit result_matches(expect_t expected, cal_rule_ref_t result,
                                        logic [ACTION_WIDTH-1:0] action);
    if (!expected.found) begin
      return result.no_match;
    end
    return !result.no_match && (result.index == expected.index) && (action == expected.action);
  endfunction

  // MONITOR AND TRAFFIC
  // Every check and every model change happens here, in one process, in cycle order.
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      cache_search_req_valid_d <= 1'b0;
      cache_search_act_read_d <= 1'b0;
      hit_check_pending = 1'b0;
      stage_hold_count  = 0;
      command_pending   = 1'b0;
      window_open       = 1'b0;
      starve_pending    = 1'b0;
      init_cycle        = 0;
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (requests[entry].busy) begin
          requests_dropped++;
        end
        requests[entry].busy = 1'b0;
      end
    end else begin
      cycle <= cycle + 1;

      if (cycle > WatchdogCycles) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end

      // Init sweep
      if (search_init_done && (init_cycle == 0)) begin
        init_cycle = cycle;
        checks++;
        if (cycle > InitLimit) begin
          $fatal(1, "init sweep took %0d cycles", cycle);
        end
      end

      // Events
      if (search_event_search) search_events++;
      if (search_event_probe) probe_events++;
      if (search_event_search != cache_search_req_valid_d) begin
        $fatal(1, "search event %0b for request %0b", search_event_search,
               cache_search_req_valid_d);
      end
      if (search_cache_act_starve) starve_pulses++;

      // Responses
      if (search_tracker_resp_valid) begin
        int unsigned entry;
        entry = search_tracker_resp_entry;
        if ($test$plusargs("trace")) begin
          $display("%0d response entry %0d no_match %0b index %0d", cycle, entry,
                   search_tracker_resp_result.no_match, search_tracker_resp_result.index);
        end
        if (!requests[entry].busy) begin
          $fatal(1, "response for idle entry %0d", entry);
        end
        if (!result_matches(
                requests[entry].expected, search_tracker_resp_result, search_tracker_resp_action
            )) begin
          $fatal(
              1,
              "entry %0d key %h: got no_match=%0b index=%0d action=%h, expected found=%0b index=%0d action=%h",
              entry, requests[entry].key, search_tracker_resp_result.no_match,
              search_tracker_resp_result.index, search_tracker_resp_action,
              requests[entry].expected.found, requests[entry].expected.index,
              requests[entry].expected.action);
        end
        checks++;
        responses_seen++;
        requests[entry].busy = 1'b0;
      end

      // Requests issued this cycle, classified against the rules before any update point
      // that completes in this same cycle
      if (cache_search_req_valid_d) begin
        int unsigned entry;
        entry = cache_search_req_entry_d;
        if (cache_search_req_epoch_d != update_epoch) begin
          $fatal(1, "request epoch differs from the current epoch");
        end
        requests[entry].busy = 1'b1;
        if ($test$plusargs("trace")) $display("%0d request entry %0d", cycle, entry);
        requests[entry].key = cache_search_req_key_d;
        requests[entry].issued = cycle;
        requests[entry].expected = model_search(cache_search_req_key_d);
        if (window_open) begin
          window_requests++;
        end
        requests_sent++;
      end

      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (requests[entry].busy && (cycle - requests[entry].issued > RequestTimeout)) begin
          $fatal(1, "entry %0d got no response in %0d cycles", entry, RequestTimeout);
        end
      end

      // Decision stage action RAM reads
      if (hit_check_pending) begin
        if (search_arb_act_data != hit_check_action) begin
          $fatal(1, "hit read of index %0d returned %h, expected %h", hit_check_index,
                 search_arb_act_data, hit_check_action);
        end
        checks++;
      end
      hit_check_pending = cache_search_act_read_d;
      if (cache_search_act_read_d) begin
        hit_check_index  = cache_search_act_index_d;
        hit_check_action = model_action[cache_search_act_index_d];
        hit_reads++;
      end

      // Commands
      if (regs_update_cmd_valid) begin
        if (command_pending) begin
          $fatal(1, "second command before the first completed");
        end
        command_pending     = 1'b1;
        command_seen        = regs_update_cmd;
        command_cycle       = cycle;
        command_expect_busy = sequencer_expect_busy || (init_cycle == 0);
      end
      if (update_regs_done) begin
        cal_status_e expected;
        if (!command_pending) begin
          $fatal(1, "done without a command");
        end
        command_pending = 1'b0;
        if (cycle - command_cycle > PrepareLimit) begin
          $fatal(1, "command took %0d cycles", cycle - command_cycle);
        end
        if (32'(cycle - command_cycle) > prepare_max) begin
          prepare_max = 32'(cycle - command_cycle);
        end
        expected = command_expect_busy ? STATUS_BUSY : model_status(command_seen);
        if (update_regs_status == STATUS_TABLE_FULL) begin
          table_full_count++;
          // The crowd test fills its rows on purpose, so a refusal is a legal outcome there
          if (table_full_allowed && (expected == STATUS_OK)) begin
            expected = STATUS_TABLE_FULL;
          end
        end
        if (update_regs_status != expected) begin
          $fatal(1, "command %s index %0d group %0d: status %s, expected %s",
                 command_seen.cmd.name(), command_seen.index, command_seen.group,
                 update_regs_status.name(), expected.name());
        end
        checks++;
        status_seen[update_regs_status] = 1'b1;
        if (update_regs_status == STATUS_OK) begin
          commands_ok++;
          case (command_seen.cmd)
            CMD_INSERT: begin
              window_open = 1'b1;
              stage_hold_count = stage_hold_cycles;
              stage_hold_epoch = update_epoch;
              model_add(command_seen);
            end
            CMD_DELETE: begin
              window_open = 1'b1;
              stage_hold_count = stage_hold_cycles;
              stage_hold_epoch = update_epoch;
              model_remove(command_seen.index);
            end
            CMD_MASK: model_mask[command_seen.group] = command_seen.value;
            default:  ;
          endcase
        end else begin
          commands_refused++;
        end
      end else if (window_open && !update_busy) begin
        if ($test$plusargs("trace")) $display("%0d window closed", cycle);
        window_open = 1'b0;
        if (update_cycles > update_cycles_max) begin
          update_cycles_max = update_cycles;
        end
      end

      // A header accepted before the update point can sit in the parser for a while, which
      // holds back the rule store write
      parser_valid_stages <= (stage_hold_count != 0) ? 8'h01 : 8'h00;
      parser_epoch_stages <= {8{stage_hold_epoch}};
      if (stage_hold_count != 0) begin
        stage_hold_count--;
      end

      // Next cycle's request
      cache_search_req_valid_d <= 1'b0;
      request_now = 1'b0;
      if (search_init_done) begin
        if (sweep_keys.size() != 0) request_now = 1'b1;
        else if (traffic_on) request_now = $urandom_range(99) < request_percent;
      end
      if (request_now) begin
        int unsigned free_entries[$];
        free_entries.delete();
        for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
          if (!requests[entry].busy && !(cache_search_req_valid_d &&
                                        (cache_search_req_entry_d == entry))) begin
            free_entries.push_back(entry);
          end
        end
        if (free_entries.size() != 0) begin
          cal_key_t key;
          if (sweep_keys.size() != 0) begin
            key = sweep_keys.pop_front();
          end else if ($urandom_range(99) < focus_percent) begin
            key = focus_key | (random_key() & ~focus_mask);
          end else begin
            bit near_deleted;
            bit near_used;
            near_deleted = 1'b0;
            if (deleted_keys.size() != 0) near_deleted = $urandom_range(99) < 10;
            near_used = 1'b0;
            if (!near_deleted && used_list.size() != 0) near_used = $urandom_range(99) < match_percent;
            if (near_deleted) begin
              int unsigned pick;
              pick = $urandom_range(deleted_keys.size() - 1);
              key  = deleted_keys[pick] | (random_key() & ~deleted_masks[pick]);
            end else if (near_used) begin
              key = matching_key(used_list[$urandom_range(used_list.size()-1)]);
            end else begin
              key = random_key();
            end
          end
          cache_search_req_valid_d <= 1'b1;
          cache_search_req_entry_d <= MISS_ID_WIDTH'(free_entries[$urandom_range(
              free_entries.size()-1
          )]);
          cache_search_req_key_d <= key;
        end
      end

      // Next cycle's hit read. A starve request gets a free cycle within three cycles.
      if (search_cache_act_starve && !starve_pending) begin
        starve_pending = 1'b1;
        free_countdown = $urandom_range(2);
      end
      cache_search_act_read_d <= 1'b0;
      if (starve_pending && (free_countdown == 0)) begin
        starve_pending = 1'b0;
      end else begin
        if (starve_pending) begin
          free_countdown--;
        end
        hit_read_now = 1'b0;
        if (traffic_on && search_init_done && used_list.size() != 0) begin
          hit_read_now = $urandom_range(99) < hit_read_percent;
        end
        if (hit_read_now) begin
          cache_search_act_read_d <= 1'b1;
          cache_search_act_index_d <= RULE_INDEX_WIDTH'(used_list[$urandom_range(
              used_list.size()-1
          )]);
        end
      end
    end
  end

  assign cache_search_req_epoch_d = update_epoch;

  // COMMAND SEQUENCER
  task automatic run_command(cal_rule_cmd_t command, bit expect_busy, output cal_status_e status);
    int unsigned wait_cycles;
    @(posedge clk);
    regs_update_cmd       <= command;
    regs_update_cmd_valid <= 1'b1;
    sequencer_expect_busy = expect_busy;
    @(posedge clk);
    regs_update_cmd_valid <= 1'b0;
    wait_cycles = 0;
    while (!update_regs_done) begin
      @(posedge clk);
      wait_cycles++;
    end
    status = update_regs_status;
  endtask

  // Waits for the update in flight to commit
  task automatic wait_commit();
    @(posedge clk);
    while (update_busy) begin
      @(posedge clk);
    end
  endtask

  task automatic command(cal_rule_cmd_t command, output cal_status_e status);
    run_command(command, 1'b0, status);
    wait_commit();
  endtask

  function automatic cal_rule_cmd_t rule_command(cal_cmd_e kind, int unsigned index,
                                                 int unsigned group, cal_key_t value,
                                                 int unsigned priority_level, int unsigned action);
    cal_rule_cmd_t result;
    result.cmd            = kind;
    result.index          = RULE_INDEX_WIDTH'(index);
    result.group          = GROUP_WIDTH'(group);
    result.value          = value;
    result.priority_level = PRIORITY_WIDTH'(priority_level);
    result.action         = ACTION_WIDTH'(action);
    return result;
  endfunction

  task automatic set_mask(int unsigned group, cal_key_t mask);
    cal_status_e status;
    command(rule_command(CMD_MASK, 0, group, mask, 0, 0), status);
  endtask

  task automatic insert_random(int unsigned index, int unsigned group, int unsigned priority_span,
                               output cal_status_e status);
    command(
        rule_command(
        CMD_INSERT, index, group, random_key(), $urandom_range(priority_span), $urandom_range(65535)
        ), status);
  endtask

  task automatic delete_rule(int unsigned index, output cal_status_e status);
    command(rule_command(CMD_DELETE, index, 0, '0, 0, 0), status);
  endtask

  task automatic drain_searches();
    bit busy;
    int unsigned guard;
    traffic_on = 1'b0;
    guard = 0;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        busy |= requests[entry].busy;
      end
      guard++;
      if (guard > RequestTimeout) begin
        $fatal(1, "searches did not drain");
      end
    end while (busy || !search_idle);
  endtask

  // A search for every stored rule, by a key built from it
  task automatic sweep_rules();
    traffic_on = 1'b0;
    for (int unsigned position = 0; position < used_list.size(); position++) begin
      sweep_keys.push_back(matching_key(used_list[position]));
    end
    $display("sweeping %0d rules", sweep_keys.size());
    while (sweep_keys.size() != 0) begin
      @(posedge clk);
    end
    drain_searches();
  endtask

  // TESTS
  task automatic test_random();
    cal_status_e status;
    // Narrow masks give many matches per key and many duplicate refusals.
    for (int unsigned group = 0; group < NUM_GROUPS - 1; group++) begin
      if (group < 4) begin
        set_mask(group, sparse_mask(6 + group * 2));
      end else begin
        set_mask(group, random_mask(10 + group * 5));
      end
    end
    // Bursts of commands under light traffic, then heavy traffic on a fixed rule set, so most
    // results are checked exactly
    hit_read_percent = 50;
    match_percent    = 70;
    traffic_on       = 1'b1;
    for (int unsigned round = 0; round < 10; round++) begin
      request_percent = 3;
      for (int unsigned step = 0; step < 150; step++) begin
        int unsigned index;
        bit delete_now;
        delete_now = 1'b0;
        if (used_list.size() > 300) delete_now = $urandom_range(2) == 0;
        if (delete_now) begin
          delete_rule(used_list[$urandom_range(used_list.size()-1)], status);
        end else begin
          index = $urandom_range(NUM_RULES - 1);
          insert_random(index, $urandom_range(NUM_GROUPS - 1), (step % 2 == 1) ? 15 : 65535,
                        status);
        end
        repeat ($urandom_range(20)) @(posedge clk);
      end
      // A few commands under heavy traffic, where many searches meet the update in flight
      request_percent = 60;
      repeat (4) begin
        repeat (1000) @(posedge clk);
        if ($urandom_range(1) == 0) begin
          delete_rule(used_list[$urandom_range(used_list.size()-1)], status);
        end else begin
          insert_random($urandom_range(NUM_RULES - 1), $urandom_range(NUM_GROUPS - 1), 15, status);
        end
      end
    end
    // Refusals on purpose: used index, free index, group busy
    insert_random(used_list[0], 0, 10, status);
    delete_rule(NUM_RULES - 1, status);
    if (model_used[NUM_RULES-1]) delete_rule(NUM_RULES - 1, status);
    delete_rule(NUM_RULES - 1, status);
    set_mask(model_group[used_list[0]], '0);
    drain_searches();
    sweep_rules();
  endtask

  task automatic test_capacity();
    cal_status_e status;
    int unsigned order  [NUM_RULES];
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      set_mask(group, random_mask(50));
    end
    for (int unsigned index = 0; index < NUM_RULES; index++) begin
      order[index] = index;
    end
    order.shuffle();
    request_percent  = 2;
    hit_read_percent = 70;
    match_percent    = 80;
    traffic_on       = 1'b1;
    for (int unsigned position = 0; position < NUM_RULES; position++) begin
      insert_random(order[position], $urandom_range(NUM_GROUPS - 1), 65535, status);
      if (status != STATUS_OK) begin
        $fatal(1, "insert %0d of %0d refused with %s", position, NUM_RULES, status.name());
      end
    end
    $display("inserted %0d rules", used_list.size());
    // Churn at full occupancy, reusing the freed index
    request_percent = 5;
    for (int unsigned step = 0; step < 1000; step++) begin
      int unsigned index;
      index = used_list[$urandom_range(used_list.size()-1)];
      delete_rule(index, status);
      insert_random(index, $urandom_range(NUM_GROUPS - 1), 65535, status);
      if (status != STATUS_OK) begin
        $fatal(1, "churn insert %0d refused with %s", step, status.name());
      end
    end
    request_percent = 60;
    repeat (5000) @(posedge clk);
    drain_searches();
    sweep_rules();
  endtask

  task automatic test_status();
    cal_status_e status;
    cal_key_t value;
    // Two groups with narrow masks, so a duplicate is easy to build
    set_mask(1, sparse_mask(8));
    set_mask(2, random_mask(50));
    value = random_key();
    command(rule_command(CMD_INSERT, 5, 1, value, 7, 16'h1234), status);
    command(rule_command(CMD_INSERT, 5, 2, random_key(), 7, 16'h1234), status);  // index used
    command(rule_command(CMD_INSERT, 6, 1, value ^ ~model_mask[1], 9, 16'h2345),
            status);  // duplicate
    command(rule_command(CMD_INSERT, 6, 2, value, 9, 16'h2345), status);
    command(rule_command(CMD_DELETE, 7, 0, '0, 0, 0), status);  // index free
    command(rule_command(CMD_MASK, 0, 1, random_key(), 0, 0), status);  // group busy
    command(rule_command(CMD_MASK, 0, 3, random_key(), 0, 0), status);
    command(rule_command(CMD_NONE, 0, 3, random_key(), 0, 0), status);  // bad command
    // A command right after an update point finds the update in flight
    run_command(rule_command(CMD_INSERT, 8, 2, random_key(), 3, 16'h3456), 1'b0, status);
    run_command(rule_command(CMD_INSERT, 9, 2, random_key(), 3, 16'h4567), 1'b1, status);
    wait_commit();
    run_command(rule_command(CMD_DELETE, 8, 0, '0, 0, 0), 1'b0, status);
    run_command(rule_command(CMD_MASK, 0, 4, '0, 0, 0), 1'b1, status);
    wait_commit();
    command(rule_command(CMD_DELETE, 5, 0, '0, 0, 0), status);
    command(rule_command(CMD_MASK, 0, 1, '0, 0, 0), status);  // group empty again
    // Equal priorities tie to the lower index
    set_mask(5, sparse_mask(4));
    set_mask(6, sparse_mask(4));
    command(rule_command(CMD_INSERT, 100, 5, random_key(), 50, 16'h0100), status);
    command(rule_command(CMD_INSERT, 50, 6, random_key(), 50, 16'h0050), status);
    command(rule_command(CMD_INSERT, 10, 0, random_key(), 50, 16'h0010), status);
    request_percent  = 40;
    hit_read_percent = 90;
    match_percent    = 50;
    traffic_on       = 1'b1;
    repeat (3000) @(posedge clk);

    // Pending rule patch: a busy search engine delays the store write, and searches requested
    // meanwhile must see an insert into an empty group that outranks a rule probed first, and
    // must no longer see a deleted rule.
    value = random_key();
    set_mask(10, sparse_mask(6));
    set_mask(11, sparse_mask(6));
    command(rule_command(CMD_INSERT, 200, 10, value, 100, 16'h0200), status);
    focus_key       = value;
    focus_mask      = model_mask[10] | model_mask[11];
    focus_percent   = 50;
    request_percent = 90;
    repeat (500) @(posedge clk);
    stage_hold_cycles = 400;
    command(rule_command(CMD_INSERT, 300, 11, value, 200, 16'h0300), status);
    repeat (500) @(posedge clk);
    command(rule_command(CMD_DELETE, 300, 0, '0, 0, 0), status);
    repeat (500) @(posedge clk);
    stage_hold_cycles = 0;
    focus_percent = 0;
    drain_searches();
    sweep_rules();
    for (int code = STATUS_OK; code <= STATUS_BAD_COMMAND; code++) begin
      if ((code != STATUS_TABLE_FULL) && !status_seen[code]) begin
        $fatal(1, "status %s never seen", cal_status_e'(code));
      end
      checks++;
    end
  endtask

  // RESET
  // Reset in mid-traffic, with a command in its prepare. The init sweep must clear every rule,
  // and a command in the first cycle after reset is refused as busy.
  function automatic void model_clear();
    for (int unsigned index = 0; index < NUM_RULES; index++) begin
      model_used[index] = 1'b0;
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      model_mask[group]  = '0;
      model_count[group] = 0;
    end
    used_list.delete();
    deleted_keys.delete();
    deleted_masks.delete();
  endfunction

  task automatic test_reset();
    cal_status_e status;
    cal_key_t old_keys[$];
    int unsigned index;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      set_mask(group, random_mask(3 * group));
    end
    for (int unsigned count = 0; count < 200; count++) begin
      insert_random($urandom_range(NUM_RULES - 1), $urandom_range(NUM_GROUPS - 1), 65535, status);
    end
    for (int unsigned position = 0; position < used_list.size(); position++) begin
      old_keys.push_back(matching_key(used_list[position]));
    end
    request_percent  = 60;
    hit_read_percent = 50;
    match_percent    = 70;
    traffic_on       = 1'b1;
    repeat (2000) @(posedge clk);

    @(posedge clk);
    index = 0;
    if (used_list.size() != NUM_RULES) index = $urandom_range(NUM_RULES - 1);
    regs_update_cmd <= rule_command(
        CMD_INSERT,
        index,
        3,
        random_key(),
        7,
        7
    );
    regs_update_cmd_valid <= 1'b1;
    sequencer_expect_busy = 1'b0;
    @(posedge clk);
    regs_update_cmd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    traffic_on = 1'b0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    model_clear();
    rst_n <= 1'b1;
    regs_update_cmd <= rule_command(CMD_INSERT, 1, 0, '0, 1, 1);
    regs_update_cmd_valid <= 1'b1;
    sequencer_expect_busy = 1'b1;
    @(posedge clk);
    regs_update_cmd_valid <= 1'b0;
    while (!update_regs_done) @(posedge clk);
    while (!search_init_done) @(posedge clk);

    // Keys of the rules stored before reset now find nothing
    foreach (old_keys[position]) begin
      sweep_keys.push_back(old_keys[position]);
    end
    while (sweep_keys.size() != 0) @(posedge clk);
    drain_searches();
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      set_mask(group, random_mask(3 * group));
    end
    for (int unsigned count = 0; count < 100; count++) begin
      insert_random($urandom_range(NUM_RULES - 1), $urandom_range(NUM_GROUPS - 1), 65535, status);
    end
    traffic_on = 1'b1;
    repeat (2000) @(posedge clk);
    drain_searches();
    sweep_rules();
  endtask

  // ROW CROWDING
  // The store hash is linear, so a key's rows are the XOR of one column per set input bit.
  // Values are drawn from the solutions of the equations that force the top row bits of both
  // banks to zero, which puts every rule of the group into 16 rows of each bank.
  localparam int unsigned CrowdBits = 48;
  localparam int unsigned CrowdFree = 20;  // bits searched for every correction
  localparam int unsigned CrowdRowBits = 4;  // rows left free in each bank
  localparam int unsigned SyndromeWidth = 2 * (STORE_ROW_WIDTH - CrowdRowBits);

  int unsigned crowd_position[CrowdBits];
  logic [SyndromeWidth-1:0] crowd_column[CrowdBits];
  logic [SyndromeWidth-1:0] crowd_target;
  logic [CrowdFree-1:0] crowd_fix[1 << SyndromeWidth];
  bit crowd_fix_valid[1 << SyndromeWidth];

  // Toeplitz from its definition: input bit i set adds key bits i to i+31
  function automatic logic [HASH_WIDTH-1:0] store_hash(cal_key_t value,
                                                       logic [GROUP_WIDTH-1:0] group);
    logic [STORE_HASH_INPUT_WIDTH-1:0] hash_input;
    logic [HASH_WIDTH-1:0] hash;
    hash_input = {value, group};
    hash = '0;
    for (int unsigned position = 0; position < STORE_HASH_INPUT_WIDTH; position++) begin
      if (hash_input[STORE_HASH_INPUT_WIDTH-1-position]) begin
        for (int unsigned offset = 0; offset < HASH_WIDTH; offset++) begin
          hash[HASH_WIDTH-1-offset] ^= STORE_HASH_KEY[STORE_HASH_KEY_WIDTH-1-position-offset];
        end
      end
    end
    return hash;
  endfunction

  // The constrained bits: the top of row A (hash bits 31 down) and of row B (hash bit 20 down)
  function automatic logic [SyndromeWidth-1:0] syndrome(logic [HASH_WIDTH-1:0] hash);
    localparam int unsigned Half = SyndromeWidth / 2;
    return {hash[HASH_WIDTH-1-:Half], hash[HASH_WIDTH-1-STORE_ROW_WIDTH-:Half]};
  endfunction

  function automatic cal_key_t crowd_value(logic [CrowdBits-1:0] bits);
    cal_key_t value;
    value = '0;
    for (int unsigned bit_index = 0; bit_index < CrowdBits; bit_index++) begin
      value[crowd_position[bit_index]] = bits[bit_index];
    end
    return value;
  endfunction

  task automatic crowd_setup(int unsigned group);
    cal_key_t mask;
    logic [SyndromeWidth-1:0] reach;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < CrowdBits; bit_index++) begin
      int unsigned position;
      do begin
        position = $urandom_range(KEY_WIDTH - 1);
      end while (mask[position]);
      mask[position] = 1'b1;
      crowd_position[bit_index] = position;
    end
    for (int unsigned bit_index = 0; bit_index < CrowdBits; bit_index++) begin
      crowd_column[bit_index] = syndrome(store_hash(crowd_value(CrowdBits'(1) << bit_index), '0));
    end
    crowd_target = syndrome(store_hash('0, GROUP_WIDTH'(group)));
    for (int unsigned entry = 0; entry < (1 << SyndromeWidth); entry++) begin
      crowd_fix_valid[entry] = 1'b0;
    end
    for (int unsigned subset = 0; subset < (1 << CrowdFree); subset++) begin
      reach = '0;
      for (int unsigned bit_index = 0; bit_index < CrowdFree; bit_index++) begin
        if (subset[bit_index]) reach ^= crowd_column[bit_index];
      end
      if (!crowd_fix_valid[reach]) begin
        crowd_fix_valid[reach] = 1'b1;
        crowd_fix[reach] = CrowdFree'(subset);
      end
    end
    set_mask(group, mask);
  endtask

  function automatic cal_key_t crowd_key(int unsigned group);
    logic [CrowdBits-1:0] bits;
    logic [SyndromeWidth-1:0] error;
    logic [HASH_WIDTH-1:0] hash;
    do begin
      bits  = {$urandom(), $urandom()};
      error = crowd_target;
      for (int unsigned bit_index = 0; bit_index < CrowdBits; bit_index++) begin
        if (bits[bit_index]) error ^= crowd_column[bit_index];
      end
    end while (!crowd_fix_valid[error]);
    bits[CrowdFree-1:0] ^= crowd_fix[error];
    hash = store_hash(crowd_value(bits), GROUP_WIDTH'(group));
    if (syndrome(hash) != '0) begin
      $fatal(1, "crowded value misses its rows");
    end
    return crowd_value(bits) | (random_key() & ~model_mask[group]);
  endfunction

  task automatic test_crowd();
    cal_status_e status;
    int unsigned accepted;
    int unsigned refused;
    table_full_allowed = 1'b1;
    crowd_setup(7);
    request_percent  = 5;
    hit_read_percent = 50;
    match_percent    = 80;
    traffic_on       = 1'b1;
    accepted         = 0;
    refused          = 0;
    // 32 rows hold 64 slots, so the later inserts need moves and some are refused
    for (int unsigned step = 0; step < 600; step++) begin
      bit delete_now;
      delete_now = 1'b0;
      if (used_list.size() > 56) delete_now = $urandom_range(1) == 0;
      if (delete_now) begin
        delete_rule(used_list[$urandom_range(used_list.size()-1)], status);
      end else begin
        command(rule_command(
                CMD_INSERT,
                $urandom_range(
                    NUM_RULES - 1
                ),
                7,
                crowd_key(
                    7
                ),
                $urandom_range(
                    65535
                ),
                $urandom_range(
                    65535)
                ), status);
        if (status == STATUS_OK) accepted++;
        if (status == STATUS_TABLE_FULL) refused++;
      end
    end
    $display("crowd: %0d inserts accepted, %0d refused as full, %0d rules stored", accepted,
             refused, used_list.size());
    if ((refused == 0) || (used_list.size() < 48)) begin
      $fatal(1, "crowd test did not fill its rows");
    end
    checks++;
    request_percent = 60;
    repeat (3000) @(posedge clk);
    drain_searches();
    sweep_rules();
  endtask

  // MAIN
  initial begin
    process main_process;
    cal_status_e status;
    main_process = process::self();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    main_process.srandom(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("test %s seed %0d", test_name, seed);

    regs_update_cmd = '0;
    regs_update_cmd_valid = 1'b0;
    cache_search_req_valid_d = 1'b0;
    cache_search_req_entry_d = '0;
    cache_search_req_key_d = '0;
    cache_search_act_read_d = 1'b0;
    cache_search_act_index_d = '0;
    parser_valid_stages = '0;
    parser_epoch_stages = '0;
    stage_hold_cycles = 0;
    stage_hold_count = 0;
    stage_hold_epoch = 1'b0;
    cache_valid_stages = '0;
    cache_epoch_stages = '0;
    traffic_on = 1'b0;
    focus_percent = 0;
    for (int unsigned index = 0; index < NUM_RULES; index++) begin
      model_used[index] = 1'b0;
    end
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      model_mask[group]  = '0;
      model_count[group] = 0;
    end
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      requests[entry].busy = 1'b0;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // A command during the init sweep is refused
    repeat (10) @(posedge clk);
    run_command(rule_command(CMD_INSERT, 1, 0, '0, 1, 1), 1'b1, status);
    while (!search_init_done) @(posedge clk);

    case (test_name)
      "random":   test_random();
      "capacity": test_capacity();
      "status":   test_status();
      "crowd":    test_crowd();
      "reset":    test_reset();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase

    if (requests_sent != responses_seen + requests_dropped) begin
      $fatal(1, "%0d requests, %0d responses, %0d dropped by reset", requests_sent, responses_seen,
             requests_dropped);
    end
    if (search_events != requests_sent) begin
      $fatal(1, "%0d search events for %0d requests", search_events, requests_sent);
    end
    if (probe_events > NUM_GROUPS * search_events) begin
      $fatal(1, "%0d probes for %0d searches", probe_events, search_events);
    end
    if ((table_full_count != 0) && !table_full_allowed) begin
      $fatal(1, "%0d inserts refused with TABLE_FULL", table_full_count);
    end
    checks += 3;
    $display(
        "rules %0d, commands ok %0d refused %0d, searches %0d, during update %0d, hit reads %0d, starve cycles %0d",
        used_list.size(), commands_ok, commands_refused, requests_sent, window_requests, hit_reads,
        starve_pulses);
    $display("MEASURE probes_per_search %0.2f", real'(probe_events) / real'(search_events));
    $display("MEASURE prepare_cycles_max %0d", prepare_max);
    $display("MEASURE update_cycles_max %0d", update_cycles_max);
    $display("MEASURE init_cycles %0d", init_cycle);
    $display("RESULT PASS checks=%0d", checks);
    $finish;
  end

endmodule
