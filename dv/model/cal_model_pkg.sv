// Transaction-level reference model of the flow classification engine.
package cal_model_pkg;
  import cal_pkg::*;

  `include "cal_model_parse.svh"

  // RESET CONSTANTS
  localparam logic [RSS_KEY_WIDTH-1:0] CAL_MODEL_RSS_KEY_RESET =
      320'h6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa;
  localparam logic [39:0] CAL_MODEL_CACHE_KEY_TAIL_RESET = 40'h6d5a56da25;
  localparam int unsigned CAL_MODEL_CACHE_KEY_BYTES = CACHE_HASH_KEY_WIDTH / 8;
  localparam int unsigned CAL_MODEL_KEY_BYTES = KEY_WIDTH / 8;
  localparam int unsigned CAL_MODEL_PREPARE_MAX = 32;

  // Counters whose events are seen at the ports, so the model follows them cycle by cycle
  localparam bit [NUM_COUNTERS-1:0] CAL_MODEL_PORT_COUNTERS =
      (NUM_COUNTERS'(1) << COUNT_HEADER) | (NUM_COUNTERS'(1) << COUNT_RESULT) |
      (NUM_COUNTERS'(1) << COUNT_EXCEPTION) | (NUM_COUNTERS'(1) << COUNT_STALL) |
      (NUM_COUNTERS'(1) << COUNT_FRAG_TIMEOUT);

  // TYPES
  typedef struct {
    logic [HDR_WIDTH-1:0]    data;
    int                      frame_len;
    logic [PORT_WIDTH-1:0]   port;
    logic                    mac_error;
    logic [HANDLE_WIDTH-1:0] handle;
  } cal_model_header_t;

  typedef struct {
    cal_parse_t              parse;
    cal_exc_e                exception;
    logic [ACTION_WIDTH-1:0] action;
    logic [QUEUE_WIDTH-1:0]  queue;
    cal_rule_ref_t           rule;
    logic [HASH_WIDTH-1:0]   rss_hash;
    bit                      rss_bank;
    int                      set;
    bit                      hit;
    bit                      evict;
    string flow;
    bit                      frag_wait;   // result comes from the fragment series
    string                   frag_error;
  } cal_model_expect_t;

  typedef struct {
    bit                        used;
    logic [PRIORITY_WIDTH-1:0] priority_level;
    logic [GROUP_WIDTH-1:0]    group;
    cal_key_t                  value;
    logic [ACTION_WIDTH-1:0]   action;
  } cal_model_rule_t;

  // TOEPLITZ HASH

  // Bit-serial from the definition: every set input bit i XORs key bits i to i+31 into the result.
  function automatic logic [HASH_WIDTH-1:0] cal_toeplitz(input byte unsigned data[],
                                                         input byte unsigned key[]);
    logic [HASH_WIDTH-1:0] result;
    logic [HASH_WIDTH-1:0] window;
    int key_bits;
    result   = '0;
    window   = '0;
    key_bits = key.size() * 8;
    for (int bit_index = 0; bit_index < HASH_WIDTH; bit_index++) begin
      window = {window[HASH_WIDTH-2:0], key[bit_index/8][7-bit_index%8]};
    end
    for (int bit_index = 0; bit_index < data.size() * 8; bit_index++) begin
      int next_bit;
      if (data[bit_index/8][7-bit_index%8]) result ^= window;
      next_bit = bit_index + HASH_WIDTH;
      window = {window[HASH_WIDTH-2:0], next_bit < key_bits ? key[next_bit/8][7-next_bit%8] : 1'b0};
    end
    return result;
  endfunction

  function automatic void cal_model_rss_bytes(input cal_rss_input_t rss,
                                              output byte unsigned bytes[]);
    int address_bytes;
    bit ports;
    case (rss.kind)
      RSS_V4_2: begin
        address_bytes = 4;
        ports = 1'b0;
      end
      RSS_V4_4: begin
        address_bytes = 4;
        ports = 1'b1;
      end
      RSS_V6_2: begin
        address_bytes = 16;
        ports = 1'b0;
      end
      RSS_V6_4: begin
        address_bytes = 16;
        ports = 1'b1;
      end
      default: begin
        address_bytes = 0;
        ports = 1'b0;
      end
    endcase
    bytes = new[2 * address_bytes + (ports ? 4 : 0)];
    for (int index = 0; index < address_bytes; index++) begin
      bytes[index] = rss.src_addr[8*(address_bytes-1-index)+:8];
      bytes[address_bytes+index] = rss.dst_addr[8*(address_bytes-1-index)+:8];
    end
    if (ports) begin
      bytes[2*address_bytes+0] = rss.src_port[15:8];
      bytes[2*address_bytes+1] = rss.src_port[7:0];
      bytes[2*address_bytes+2] = rss.dst_port[15:8];
      bytes[2*address_bytes+3] = rss.dst_port[7:0];
    end
  endfunction

  function automatic void cal_model_key_bytes(input cal_key_t key, output byte unsigned bytes[]);
    logic [KEY_WIDTH-1:0] flat;
    flat  = key;
    bytes = new[CAL_MODEL_KEY_BYTES];
    for (int index = 0; index < CAL_MODEL_KEY_BYTES; index++) begin
      bytes[index] = flat[KEY_WIDTH-1-8*index-:8];
    end
  endfunction

  function automatic void cal_model_frag_bytes(input cal_frag_key_t series,
                                               output byte unsigned bytes[]);
    logic [FRAG_KEY_WIDTH-1:0] flat;
    flat  = series;
    bytes = new[FRAG_KEY_WIDTH / 8];
    for (int index = 0; index < FRAG_KEY_WIDTH / 8; index++) begin
      bytes[index] = flat[FRAG_KEY_WIDTH-1-8*index-:8];
    end
  endfunction

  // RULE STORE HASH
  // One Toeplitz hash of the masked value and group with the store's fixed key. Row A is hash
  // bits [31:21] and row B bits [20:10]. The input is padded with zero bits to whole bytes,
  // which adds nothing to the hash.
  localparam int unsigned CAL_MODEL_STORE_INPUT_WIDTH = cal_search_pkg::STORE_HASH_INPUT_WIDTH;
  localparam int unsigned CAL_MODEL_STORE_INPUT_BYTES = (CAL_MODEL_STORE_INPUT_WIDTH + 7) / 8;
  localparam int unsigned CAL_MODEL_STORE_KEY_WIDTH = cal_search_pkg::STORE_HASH_KEY_WIDTH;
  localparam logic [CAL_MODEL_STORE_KEY_WIDTH-1:0] CAL_MODEL_STORE_KEY =
      cal_search_pkg::STORE_HASH_KEY;
  localparam int unsigned CAL_MODEL_ROW_A_LOW = HASH_WIDTH - STORE_ROW_WIDTH;
  localparam int unsigned CAL_MODEL_ROW_B_LOW = CAL_MODEL_ROW_A_LOW - STORE_ROW_WIDTH;

  function automatic logic [HASH_WIDTH-1:0] cal_model_store_hash(
      input cal_key_t value, input logic [GROUP_WIDTH-1:0] group);
    logic [CAL_MODEL_STORE_INPUT_BYTES*8-1:0] flat;
    byte unsigned bytes[];
    byte unsigned key_bytes[];
    flat = '0;
    flat[CAL_MODEL_STORE_INPUT_BYTES*8-1-:CAL_MODEL_STORE_INPUT_WIDTH] = {value, group};
    bytes = new[CAL_MODEL_STORE_INPUT_BYTES];
    foreach (bytes[index]) bytes[index] = flat[CAL_MODEL_STORE_INPUT_BYTES*8-1-8*index-:8];
    key_bytes = new[CAL_MODEL_STORE_KEY_WIDTH / 8];
    foreach (key_bytes[index]) begin
      key_bytes[index] = CAL_MODEL_STORE_KEY[CAL_MODEL_STORE_KEY_WIDTH-1-8*index-:8];
    end
    return cal_toeplitz(bytes, key_bytes);
  endfunction

  function automatic int cal_model_store_row(input logic [HASH_WIDTH-1:0] hash, input int bank);
    return int'(hash[(bank == 0 ? CAL_MODEL_ROW_A_LOW : CAL_MODEL_ROW_B_LOW)+:STORE_ROW_WIDTH]);
  endfunction

  `include "cal_model_frag.svh"

  // REFERENCE MODEL
  class cal_model;

    // Configuration
    bit enable;
    logic [L4_PORT_WIDTH-1:0] vxlan_port;
    cal_port_cfg_t port_cfg[NUM_PORTS];
    logic [ACTION_WIDTH-1:0] default_action;
    logic [ACTION_WIDTH-1:0] exception_action;
    logic [15:0] frag_timeout;
    logic [15:0] frag_prescale;

    // RSS copies and cache hash key
    byte unsigned rss_key[2][RSS_KEY_BYTES];
    logic [QUEUE_WIDTH-1:0] rss_table[2][RSS_TABLE_ENTRIES];
    bit rss_active;
    int bank_users[2];
    byte unsigned cache_key[CAL_MODEL_CACHE_KEY_BYTES];

    // Rule staging and rule list
    logic [31:0] stage_value[RULE_VALUE_WORDS];
    logic [RULE_INDEX_WIDTH-1:0] stage_index;
    logic [GROUP_WIDTH-1:0] stage_group;
    logic [PRIORITY_WIDTH-1:0] stage_priority;
    logic [ACTION_WIDTH-1:0] stage_action;
    cal_model_rule_t rules[NUM_RULES];
    int used_list[$];
    cal_key_t group_mask[NUM_GROUPS];
    int group_rules[NUM_GROUPS];
    cal_status_e last_status;
    bit last_status_busy_allowed;
    bit init_may_run;
    bit update_may_run;
    bit table_full_possible;  // set by a test that fills store rows on purpose
    bit table_full_placed;  // set by a test that allows a refusal where the placement finds no slot
    int table_full_seen;

    // Rule store placement
    int store_slot[STORE_BANKS][STORE_ROWS][STORE_SLOTS];  // rule index, -1 when free
    int store_bank[NUM_RULES];  // -1 when the rule has no slot
    int store_row[NUM_RULES];
    int store_last_moves;  // moves of the last insert, -1 when it found no slot
    int store_moved_inserts;  // inserts that needed one or two moves
    int store_moves;
    int store_ties;  // inserts between two rows of equal occupancy
    int store_unplaced;  // inserts accepted although the placement found no slot

    // Flow cache
    bit way_valid[CACHE_SETS][CACHE_WAYS];
    cal_key_t way_key[CACHE_SETS][CACHE_WAYS];
    cal_rule_ref_t way_rule[CACHE_SETS][CACHE_WAYS];
    logic [PLRU_WIDTH-1:0] plru[CACHE_SETS];

    // Counters and occupancy
    longint unsigned counts[NUM_COUNTERS];
    logic [31:0] count_latch[NUM_COUNTERS];  // high word copied by a low-word read
    longint unsigned count_read[NUM_COUNTERS];  // whole count seen by the last low-word read
    bit latch_known[NUM_COUNTERS];
    bit count_known[NUM_COUNTERS];  // port counter that the model follows exactly
    bit [NUM_COUNTERS-1:0] cycle_events;  // port events of the current cycle
    bit [NUM_COUNTERS-1:0] cycle_held;  // written or cleared in the current cycle
    longint unsigned lost_events[NUM_COUNTERS];
    bit reset_tail;  // no transfer completed since reset
    int outstanding;
    int frag_firsts_in_update;  // first fragments accepted while an update may be in flight

    // Fragment table, and the cycle the testbench is in
    cal_model_frag frag;
    longint now;

    function new();
      frag = new();
      reset();
    endfunction

    // RESET
    function void reset();
      logic [CACHE_HASH_KEY_WIDTH-1:0] cache_key_flat;
      enable = 1'b0;
      vxlan_port = 16'd4789;
      foreach (port_cfg[port]) port_cfg[port] = '0;
      default_action = '0;
      exception_action = '0;
      frag_timeout = 16'd1000;
      frag_prescale = 16'd383;
      cache_key_flat = {CAL_MODEL_RSS_KEY_RESET, CAL_MODEL_CACHE_KEY_TAIL_RESET};
      for (int bank = 0; bank < 2; bank++) begin
        for (int index = 0; index < RSS_KEY_BYTES; index++) begin
          rss_key[bank][index] = CAL_MODEL_RSS_KEY_RESET[RSS_KEY_WIDTH-1-8*index-:8];
        end
        for (int index = 0; index < RSS_TABLE_ENTRIES; index++) begin
          rss_table[bank][index] = QUEUE_WIDTH'(index);
        end
        bank_users[bank] = 0;
      end
      rss_active = 1'b0;
      for (int index = 0; index < CAL_MODEL_CACHE_KEY_BYTES; index++) begin
        cache_key[index] = cache_key_flat[CACHE_HASH_KEY_WIDTH-1-8*index-:8];
      end
      foreach (stage_value[word]) stage_value[word] = '0;
      stage_index = '0;
      stage_group = '0;
      stage_priority = '0;
      stage_action = '0;
      foreach (rules[index]) rules[index] = '{used: 1'b0, default: '0};
      used_list.delete();
      foreach (group_mask[group]) begin
        group_mask[group]  = '0;
        group_rules[group] = 0;
      end
      last_status = STATUS_OK;
      last_status_busy_allowed = 1'b1;
      init_may_run = 1'b1;
      update_may_run = 1'b0;
      table_full_possible = 1'b0;
      table_full_placed = 1'b0;
      table_full_seen = 0;
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        for (int row = 0; row < STORE_ROWS; row++) begin
          for (int slot = 0; slot < STORE_SLOTS; slot++) store_slot[bank][row][slot] = -1;
        end
      end
      foreach (store_bank[index]) begin
        store_bank[index] = -1;
        store_row[index]  = 0;
      end
      store_last_moves = 0;
      store_moved_inserts = 0;
      store_moves = 0;
      store_ties = 0;
      store_unplaced = 0;
      clear_cache();
      foreach (counts[index]) begin
        counts[index] = 0;
        count_latch[index] = '0;
        count_read[index] = 0;
        latch_known[index] = 1'b1;
        count_known[index] = 1'b1;
        lost_events[index] = 0;
      end
      cycle_events = '0;
      cycle_held = '0;
      reset_tail = 1'b1;
      outstanding = 0;
      frag_firsts_in_update = 0;
      frag.reset();
    endfunction

    function void clear_cache();
      for (int set = 0; set < CACHE_SETS; set++) begin
        for (int way = 0; way < CACHE_WAYS; way++) begin
          way_valid[set][way] = 1'b0;
          way_key[set][way]   = '0;
          way_rule[set][way]  = '0;
        end
        plru[set] = '0;
      end
      frag.clear();
    endfunction

    // HASHES
    function int cache_set(cal_key_t key);
      byte unsigned bytes[];
      byte unsigned key_bytes[];
      cal_model_key_bytes(key, bytes);
      key_bytes = new[CAL_MODEL_CACHE_KEY_BYTES];
      foreach (cache_key[index]) key_bytes[index] = cache_key[index];
      return int'(cal_toeplitz(bytes, key_bytes) & (CACHE_SETS - 1));
    endfunction

    function int frag_set(cal_frag_key_t series);
      byte unsigned bytes[];
      byte unsigned key_bytes[];
      cal_model_frag_bytes(series, bytes);
      key_bytes = new[CAL_MODEL_CACHE_KEY_BYTES];
      foreach (cache_key[index]) key_bytes[index] = cache_key[index];
      return int'(cal_toeplitz(bytes, key_bytes) & (FRAG_SETS - 1));
    endfunction

    function logic [HASH_WIDTH-1:0] rss_hash(cal_rss_input_t rss, bit bank);
      byte unsigned bytes[];
      byte unsigned key_bytes[];
      if (rss.kind == RSS_NONE) return '0;
      cal_model_rss_bytes(rss, bytes);
      key_bytes = new[RSS_KEY_BYTES];
      foreach (key_bytes[index]) key_bytes[index] = rss_key[bank][index];
      return cal_toeplitz(bytes, key_bytes);
    endfunction

    // RULE LIST
    function bit rule_matches(int index, cal_key_t key);
      return (key & group_mask[rules[index].group]) == rules[index].value;
    endfunction

    // Linear priority search: larger priority wins, equal priority goes to the lower index.
    function cal_rule_ref_t search(cal_key_t key);
      cal_rule_ref_t best;
      best.no_match = 1'b1;
      best.index = '0;
      foreach (used_list[position]) begin
        int index;
        index = used_list[position];
        if (rule_matches(index, key)) begin
          if (best.no_match || rules[index].priority_level > rules[best.index].priority_level ||
              (rules[index].priority_level == rules[best.index].priority_level &&
               index < int'(best.index))) begin
            best.no_match = 1'b0;
            best.index = RULE_INDEX_WIDTH'(index);
          end
        end
      end
      return best;
    endfunction

    function cal_key_t staged_value();
      logic [RULE_VALUE_WORDS*32-1:0] flat;
      foreach (stage_value[word]) flat[32*word+:32] = stage_value[word];
      return cal_key_t'(flat[KEY_WIDTH-1:0]);
    endfunction

    function cal_status_e predict_command(cal_cmd_e command);
      cal_key_t masked;
      int index;
      index = int'(stage_index);
      case (command)
        CMD_INSERT: begin
          if (rules[index].used) return STATUS_INDEX_USED;
          masked = staged_value() & group_mask[stage_group];
          foreach (used_list[position]) begin
            if (rules[used_list[position]].group == stage_group &&
                rules[used_list[position]].value == masked) begin
              return STATUS_DUPLICATE;
            end
          end
          return STATUS_OK;
        end
        CMD_DELETE: return rules[index].used ? STATUS_OK : STATUS_INDEX_FREE;
        CMD_MASK: return group_rules[stage_group] != 0 ? STATUS_GROUP_BUSY : STATUS_OK;
        default: return STATUS_BAD_COMMAND;
      endcase
    endfunction

    // RULE STORE PLACEMENT
    // A rule may sit in bank A at its row A or in bank B at its row B, two slots a row. An
    // insert takes the emptier row. When both are full it moves residents to their other rows,
    // at most two levels deep: node 0 is the new rule's row A and node 1 its row B, and the
    // resident in slot s of node n has its other row in node 2n+2+s. The tie between two rows
    // of equal occupancy and the order among several paths are free in the design, so the model
    // takes bank A and the first path by level and node, and counts its ties. Tests that use
    // the counts build their rows so that neither choice matters.
    function int store_count(int bank, int row);
      int count;
      count = 0;
      for (int slot = 0; slot < STORE_SLOTS; slot++) if (store_slot[bank][row][slot] >= 0) count++;
      return count;
    endfunction

    function int store_other_row(int index, int bank);
      return cal_model_store_row(cal_model_store_hash(rules[index].value, rules[index].group),
                                 1 - bank);
    endfunction

    // Plans an insert: returns the number of moves, or -1 when no slot is found. Step 0 is the
    // new rule, and step m moves the resident in (bank, row, slot) to the other bank.
    function int store_plan(cal_key_t value, logic [GROUP_WIDTH-1:0] group, output int node_bank[],
                            output int node_row[], output int path[$], output bit tie);
      logic [HASH_WIDTH-1:0] hash;
      int counts[2];
      node_bank = new[cal_search_pkg::RELOC_NODES];
      node_row = new[cal_search_pkg::RELOC_NODES];
      path.delete();
      tie = 1'b0;
      hash = cal_model_store_hash(value, group);
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        node_bank[bank] = bank;
        node_row[bank] = cal_model_store_row(hash, bank);
        counts[bank] = store_count(bank, node_row[bank]);
      end
      if (counts[0] < STORE_SLOTS || counts[1] < STORE_SLOTS) begin
        tie = counts[0] == counts[1];
        path.push_back(counts[1] < counts[0] ? 1 : 0);
        return 0;
      end

      // Both rows are full, so the first level of the tree is known
      for (int node = 0; node < cal_search_pkg::RELOC_PARENTS; node++) begin
        if (node >= 2 && node < cal_search_pkg::RELOC_LEVEL3_FIRST) begin
          if (store_count(node_bank[node], node_row[node]) < STORE_SLOTS) begin
            path.push_back((node - 2) / 2);
            path.push_back(node);
            return 1;
          end
        end
        for (int slot = 0; slot < STORE_SLOTS; slot++) begin
          int child;
          child = 2 * node + 2 + slot;
          node_bank[child] = 1 - node_bank[node];
          node_row[child] = store_other_row(store_slot[node_bank[node]][node_row[node]][slot],
                                            node_bank[node]);
        end
      end

      // Every node of the first level is full as well
      for (int node = cal_search_pkg::RELOC_LEVEL3_FIRST; node < cal_search_pkg::RELOC_NODES;
           node++) begin
        if (store_count(node_bank[node], node_row[node]) < STORE_SLOTS) begin
          path.push_back(((node - 2) / 2 - 2) / 2);
          path.push_back((node - 2) / 2);
          path.push_back(node);
          return 2;
        end
      end
      return -1;
    endfunction

    function void store_put(int index, int bank, int row);
      for (int slot = 0; slot < STORE_SLOTS; slot++) begin
        if (store_slot[bank][row][slot] < 0) begin
          store_slot[bank][row][slot] = index;
          store_bank[index] = bank;
          store_row[index] = row;
          return;
        end
      end
    endfunction

    function void store_remove(int index);
      if (store_bank[index] < 0) return;
      for (int slot = 0; slot < STORE_SLOTS; slot++) begin
        if (store_slot[store_bank[index]][store_row[index]][slot] == index) begin
          store_slot[store_bank[index]][store_row[index]][slot] = -1;
        end
      end
      store_bank[index] = -1;
    endfunction

    // Places a rule that is already in the rule list, moving residents farthest first. The path
    // names nodes from the new rule's row outwards, and each move takes the resident in the slot
    // of the parent node that leads to the child.
    function void store_place(int index);
      int node_bank[];
      int node_row[];
      int path[$];
      bit tie;
      int moves;
      moves = store_plan(rules[index].value, rules[index].group, node_bank, node_row, path, tie);
      store_last_moves = moves;
      if (tie) store_ties++;
      if (moves < 0) begin
        store_unplaced++;
        return;
      end
      if (moves == 0) begin
        store_put(index, path[0], node_row[path[0]]);
        return;
      end
      for (int step = moves; step > 0; step--) begin
        int parent;
        int child;
        int resident;
        parent = path[step-1];
        child = path[step];
        resident = store_slot[node_bank[parent]][node_row[parent]][(child-2)%2];
        store_remove(resident);
        store_put(resident, node_bank[child], node_row[child]);
      end
      store_put(index, node_bank[path[0]], node_row[path[0]]);
      store_moved_inserts++;
      store_moves += moves;
    endfunction

    // True when the staged insert finds no slot under the model's placement
    function bit store_full_for_stage();
      int node_bank[];
      int node_row[];
      int path[$];
      bit tie;
      return store_plan(staged_value() & group_mask[stage_group], stage_group, node_bank, node_row,
                        path, tie) < 0;
    endfunction

    // Applies a command at its update point. Cache entries made stale by it are dropped,
    // which is what the scrub leaves behind once the update has committed.
    function void apply_command(cal_cmd_e command);
      int index;
      index = int'(stage_index);
      case (command)
        CMD_INSERT: begin
          rules[index].used = 1'b1;
          rules[index].priority_level = stage_priority;
          rules[index].group = stage_group;
          rules[index].value = staged_value() & group_mask[stage_group];
          rules[index].action = stage_action;
          used_list.push_back(index);
          group_rules[stage_group]++;
          store_place(index);
          for (int set = 0; set < CACHE_SETS; set++) begin
            for (int way = 0; way < CACHE_WAYS; way++) begin
              if (way_valid[set][way] && rule_matches(index, way_key[set][way])) begin
                way_valid[set][way] = 1'b0;
              end
            end
          end
        end
        CMD_DELETE: begin
          int found[$];
          rules[index].used = 1'b0;
          group_rules[rules[index].group]--;
          store_remove(index);
          found = used_list.find_first_index(item) with (item == index);
          if (found.size() != 0) used_list.delete(found[0]);
          for (int set = 0; set < CACHE_SETS; set++) begin
            for (int way = 0; way < CACHE_WAYS; way++) begin
              if (way_valid[set][way] && !way_rule[set][way].no_match &&
                  int'(way_rule[set][way].index) == index) begin
                way_valid[set][way] = 1'b0;
              end
            end
          end
        end
        CMD_MASK: group_mask[stage_group] = staged_value();
        default:  ;
      endcase
    endfunction

    // FLOW CACHE
    function int plru_victim(int set);
      if (!plru[set][0]) return plru[set][1] ? 1 : 0;
      return plru[set][2] ? 3 : 2;
    endfunction

    function void plru_touch(int set, int way);
      if (way < 2) begin
        plru[set][0] = 1'b1;
        plru[set][1] = (way == 0);
      end else begin
        plru[set][0] = 1'b0;
        plru[set][2] = (way == 2);
      end
    endfunction

    function void cache_lookup(cal_key_t key, cal_rule_ref_t rule, int set, output bit hit,
                               output bit evict);
      int victim;
      hit   = 1'b0;
      evict = 1'b0;
      for (int way = 0; way < CACHE_WAYS; way++) begin
        if (way_valid[set][way] && way_key[set][way] == key) begin
          hit = 1'b1;
          plru_touch(set, way);
          counts[COUNT_HIT]++;
          return;
        end
      end
      victim = -1;
      for (int way = CACHE_WAYS - 1; way >= 0; way--) begin
        if (!way_valid[set][way]) victim = way;
      end
      if (victim < 0) begin
        victim = plru_victim(set);
        evict  = 1'b1;
        counts[COUNT_EVICT]++;
      end
      way_valid[set][victim] = 1'b1;
      way_key[set][victim]   = key;
      way_rule[set][victim]  = rule;
      plru_touch(set, victim);
      counts[COUNT_MISS]++;
      counts[COUNT_SEARCH]++;
      counts[COUNT_FILL]++;
    endfunction

    // HEADERS AND RESULTS
    function cal_parse_t parse(logic [HDR_WIDTH-1:0] data, int frame_len, logic mac_error,
                               logic [PORT_WIDTH-1:0] port);
      return cal_model_parse(data, frame_len, mac_error, port, port_cfg[port], vxlan_port);
    endfunction

    function cal_model_expect_t accept(cal_model_header_t header);
      cal_model_expect_t expected;
      cal_frag_route_t route;
      expected.parse = parse(header.data, header.frame_len, header.mac_error, header.port);
      expected.exception = expected.parse.exception;
      expected.rss_bank = rss_active;
      expected.hit = 1'b0;
      expected.evict = 1'b0;
      expected.rule = '0;
      expected.rss_hash = '0;
      expected.set = -1;
      expected.flow = $sformatf("%h", expected.parse.key);
      port_event(COUNT_HEADER);
      route = frag.lookup(expected.parse, int'(header.handle), now,
                          expected.parse.frag.is_fragment ? frag_set(expected.parse.frag.series) : 0,
                          int'(frag_timeout), int'(frag_prescale));
      expected.frag_error = route.error;
      expected.frag_wait = route.kind == FRAG_ROUTE_WAIT || route.kind == FRAG_ROUTE_EITHER;
      if (route.kind == FRAG_ROUTE_REFUSED) expected.exception = route.exception;
      if (expected.frag_wait) begin
        expected.action = '0;
        expected.queue  = '0;
      end else if (expected.exception != EXC_NONE) begin
        expected.action = exception_action;
        expected.queue  = '0;
      end else begin
        expected.rule = search(expected.parse.key);
        expected.action = expected.rule.no_match ? default_action : rules[expected.rule.index].action;
        expected.rss_hash = rss_hash(expected.parse.rss, rss_active);
        expected.queue = rss_table[rss_active][expected.rss_hash[RSS_TABLE_INDEX_WIDTH-1:0]];
        expected.set = cache_set(expected.parse.key);
        cache_lookup(expected.parse.key, expected.rule, expected.set, expected.hit, expected.evict);
      end
      if (route.kind == FRAG_ROUTE_FIRST) begin
        if (update_may_run) frag_firsts_in_update++;
        frag.write_back(int'(header.handle), '{
                        action: expected.action,
                        queue: expected.queue,
                        exception: expected.exception
                        });
      end
      bank_users[rss_active]++;
      outstanding++;
      return expected;
    endfunction

    // Checks a result that the fragment table decides and counts its exception.
    function string frag_result(logic [HANDLE_WIDTH-1:0] handle, logic [EXC_WIDTH-1:0] exception,
                                logic [ACTION_WIDTH-1:0] action, logic [QUEUE_WIDTH-1:0] queue);
      string message;
      bit timed_out;
      bit waiting;
      waiting = frag.waits.exists(int'(handle));
      message = frag.result(int'(handle), cal_exc_e'(exception), action, queue, exception_action,
                            now, timed_out);
      if (timed_out) port_event(COUNT_FRAG_TIMEOUT);
      if (waiting && message == "" && exception != EXC_NONE) port_event(COUNT_EXCEPTION);
      return message;
    endfunction

    function void result_done(cal_model_expect_t expected);
      bank_users[expected.rss_bank]--;
      outstanding--;
      port_event(COUNT_RESULT);
      if (expected.exception != EXC_NONE) port_event(COUNT_EXCEPTION);
    endfunction

    // PORT COUNTERS
    // Port events wait for the end of their cycle, so that a register access completing in the
    // same cycle sees the count from the start of the cycle and a write or clear drops them.
    function void port_event(cal_counter_e counter);
      reset_tail = 1'b0;
      cycle_events[counter] = 1'b1;
    endfunction

    // Called once per clock edge, after the transfers of that edge. The synchronized reset may
    // still hold the counters after rst_n rises, so a stall before the first completed
    // transfer leaves STALL unknown until it is cleared.
    function void end_cycle(bit stall);
      if (stall) begin
        if (reset_tail) count_known[COUNT_STALL] = 1'b0;
        else cycle_events[COUNT_STALL] = 1'b1;
      end
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        if (cycle_events[counter]) begin
          if (cycle_held[counter]) lost_events[counter]++;
          else counts[counter]++;
        end
      end
      cycle_events = '0;
      cycle_held   = '0;
    endfunction

    function bit counter_exact(int counter);
      return CAL_MODEL_PORT_COUNTERS[counter] && count_known[counter];
    endfunction

    function bit counter_word(logic [APB_ADDR_WIDTH-1:0] addr, output int counter,
                              output bit high);
      int word;
      if (!in_range(addr, REG_COUNTER0, 2 * NUM_COUNTERS, word)) return 1'b0;
      counter = word / 2;
      high = word % 2 == 1;
      return 1'b1;
    endfunction

    // A completed read. A low-word read copies the high word into the counter's latch.
    function void read_done(logic [APB_ADDR_WIDTH-1:0] addr);
      int counter;
      bit high;
      reset_tail = 1'b0;
      if (counter_word(addr, counter, high) && !high) begin
        count_latch[counter] = counts[counter][63:32];
        count_read[counter] = counts[counter];
        latch_known[counter] = counter_exact(counter);
      end
    endfunction

    // REGISTERS
    function bit in_range(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_ADDR_WIDTH-1:0] base,
                          int words, output int word);
      if (addr[1:0] != 2'b00 || addr < base || addr >= base + APB_ADDR_WIDTH'(4 * words)) begin
        return 1'b0;
      end
      word = int'(addr - base) / 4;
      return 1'b1;
    endfunction

    // Read prediction: bits outside mask are not predicted (status and counters move on their own).
    function void read_expect(logic [APB_ADDR_WIDTH-1:0] addr, output logic [31:0] value,
                              output logic [31:0] mask, output bit error);
      int word;
      value = '0;
      mask  = '1;
      error = 1'b0;
      if (addr == REG_ID) value = CAL_ID_VALUE;
      else if (addr == REG_CTRL) value = {31'd0, enable};
      else if (addr == REG_STATUS) begin
        value = {28'd0, rss_active, 3'd0};
        mask  = 32'hFFFF_FFE8;
        if (init_may_run) mask[0] = 1'b0;
        else value[0] = 1'b1;
        mask[1] = 1'b0;
        mask[2] = 1'b0;
        mask[4] = 1'b0;
      end else if (addr == REG_VXLAN_PORT) value = {16'd0, vxlan_port};
      else if (in_range(addr, REG_PORT_CFG0, NUM_PORTS, word)) begin
        value = {19'd0, port_cfg[word].rss_set, 6'd0, port_cfg[word].profile};
      end else if (addr == REG_DEFAULT_ACTION) value = {16'd0, default_action};
      else if (addr == REG_EXCEPTION_ACTION) value = {16'd0, exception_action};
      else if (addr == REG_FRAG_TIMEOUT) value = {16'd0, frag_timeout};
      else if (addr == REG_FRAG_PRESCALE) value = {16'd0, frag_prescale};
      else if (addr == REG_RSS_CTRL) value = '0;
      else if (in_range(addr, REG_RSS_KEY0, RSS_KEY_WORDS, word)) begin
        for (int index = 0; index < 4; index++) begin
          value[31-8*index-:8] = rss_key[!rss_active][4*word+index];
        end
      end else if (in_range(addr, REG_RSS_TABLE0, RSS_TABLE_WORDS, word)) begin
        for (int index = 0; index < 4; index++) begin
          value[8*index+:8] = {1'b0, rss_table[!rss_active][4*word+index]};
        end
      end else if (in_range(addr, REG_CACHE_KEY0, CACHE_KEY_WORDS, word)) begin
        for (int index = 0; index < 4; index++) begin
          if (4 * word + index < CAL_MODEL_CACHE_KEY_BYTES) begin
            value[31-8*index-:8] = cache_key[4*word+index];
          end
        end
      end else if (in_range(addr, REG_RULE_VALUE0, RULE_VALUE_WORDS, word)) begin
        value = stage_value[word];
      end else if (addr == REG_RULE_INFO) value = {12'd0, stage_group, 4'd0, stage_index};
      else if (addr == REG_RULE_PRIORITY) value = {16'd0, stage_priority};
      else if (addr == REG_RULE_ACTION) value = {16'd0, stage_action};
      else if (addr == REG_RULE_CMD) value = '0;
      else if (addr == REG_RULE_STATUS) begin
        value = {28'd0, last_status};
        mask  = 32'hFFFF_FEFF;
        if (last_status_busy_allowed) mask[3:0] = 4'd0;
      end else if (addr == REG_UPDATE_CYCLES) mask = '0;
      else if (in_range(addr, REG_COUNTER0, 2 * NUM_COUNTERS, word)) begin
        if (word % 2 == 0) begin
          value = counts[word/2][31:0];
          if (!counter_exact(word / 2)) mask = '0;
        end else begin
          value = count_latch[word/2];
          if (!latch_known[word/2]) mask = '0;
        end
      end else error = 1'b1;
    endfunction

    function bit read_only(logic [APB_ADDR_WIDTH-1:0] addr);
      return addr == REG_ID || addr == REG_STATUS || addr == REG_RULE_STATUS ||
          addr == REG_UPDATE_CYCLES;
    endfunction

    function bit mapped(logic [APB_ADDR_WIDTH-1:0] addr);
      logic [31:0] value;
      logic [31:0] mask;
      bit error;
      read_expect(addr, value, mask, error);
      return !error;
    endfunction

    // Applies a completed write and checks its pslverr. Returns an empty string when consistent.
    function string write(logic [APB_ADDR_WIDTH-1:0] addr, logic [31:0] data, logic [3:0] strb,
                          bit observed_error);
      int word;
      int counter;
      bit high;
      reset_tail = 1'b0;
      if (strb != 4'b1111 || !mapped(addr) || read_only(addr)) begin
        if (!observed_error)
          return $sformatf("write 0x%03h strb %b completed without pslverr", addr, strb);
        return "";
      end
      if (addr == REG_RULE_CMD) return command(cal_cmd_e'(data[1:0]), observed_error);
      if (in_range(
              addr, REG_RSS_KEY0, RSS_KEY_WORDS, word
          ) || in_range(
              addr, REG_RSS_TABLE0, RSS_TABLE_WORDS, word
          )) begin
        if (observed_error) begin
          if (bank_users[!rss_active] == 0) begin
            return $sformatf("RSS shadow write 0x%03h refused with no header on the shadow copy",
                             addr);
          end
          return "";
        end
      end else if (in_range(addr, REG_CACHE_KEY0, CACHE_KEY_WORDS, word)) begin
        if (enable || outstanding != 0) begin
          if (!observed_error) return $sformatf("cache key write 0x%03h accepted while busy", addr);
          return "";
        end
        if (observed_error) return "";
      end else if (observed_error) begin
        return $sformatf("write 0x%03h data 0x%08h completed with pslverr", addr, data);
      end

      if (addr == REG_CTRL) begin
        enable = data[0];
        if (data[1]) begin
          foreach (counts[index]) begin
            counts[index] = 0;
            count_known[index] = 1'b1;
          end
          cycle_held = '1;
        end
      end else if (counter_word(addr, counter, high)) begin
        if (high) counts[counter][63:32] = data;
        else counts[counter][31:0] = data;
        cycle_held[counter] = 1'b1;
      end else if (addr == REG_VXLAN_PORT) vxlan_port = data[15:0];
      else if (in_range(addr, REG_PORT_CFG0, NUM_PORTS, word)) begin
        port_cfg[word].profile = cal_profile_e'(data[1:0]);
        port_cfg[word].rss_set = data[12:8];
      end else if (addr == REG_DEFAULT_ACTION) default_action = data[15:0];
      else if (addr == REG_EXCEPTION_ACTION) exception_action = data[15:0];
      else if (addr == REG_FRAG_TIMEOUT || addr == REG_FRAG_PRESCALE) begin
        int old_timeout;
        int old_prescale;
        old_timeout  = int'(frag_timeout);
        old_prescale = int'(frag_prescale);
        if (addr == REG_FRAG_TIMEOUT) frag_timeout = data[15:0];
        else frag_prescale = data[15:0];
        return frag.config_change(now, old_timeout, old_prescale, int'(frag_timeout),
                                  int'(frag_prescale));
      end else if (addr == REG_RSS_CTRL) begin
        if (data[0]) rss_active = !rss_active;
      end else if (in_range(addr, REG_RSS_KEY0, RSS_KEY_WORDS, word)) begin
        for (int index = 0; index < 4; index++)
        rss_key[!rss_active][4*word+index] = data[31-8*index-:8];
      end else if (in_range(addr, REG_RSS_TABLE0, RSS_TABLE_WORDS, word)) begin
        for (int index = 0; index < 4; index++) begin
          rss_table[!rss_active][4*word+index] = data[8*index+:QUEUE_WIDTH];
        end
      end else if (in_range(addr, REG_CACHE_KEY0, CACHE_KEY_WORDS, word)) begin
        for (int index = 0; index < 4; index++) begin
          if (4 * word + index < CAL_MODEL_CACHE_KEY_BYTES)
            cache_key[4*word+index] = data[31-8*index-:8];
        end
        clear_cache();
      end else if (in_range(addr, REG_RULE_VALUE0, RULE_VALUE_WORDS, word)) begin
        stage_value[word] = word == RULE_VALUE_WORDS - 1 ? {24'd0, data[7:0]} : data;
      end else if (addr == REG_RULE_INFO) begin
        stage_index = data[11:0];
        stage_group = data[19:16];
      end else if (addr == REG_RULE_PRIORITY) stage_priority = data[15:0];
      else if (addr == REG_RULE_ACTION) stage_action = data[15:0];
      return "";
    endfunction

    // A command may also be refused with BUSY while the init sweep or an update may still run.
    function string command(cal_cmd_e cmd, bit observed_error);
      cal_status_e predicted;
      bit busy_possible;
      predicted = predict_command(cmd);
      busy_possible = init_may_run || update_may_run;
      if (observed_error && predicted == STATUS_OK && cmd == CMD_INSERT &&
          (table_full_possible || (table_full_placed && store_full_for_stage()))) begin
        last_status = STATUS_TABLE_FULL;
        last_status_busy_allowed = busy_possible;
        table_full_seen++;
        return "";
      end
      if (observed_error && predicted == STATUS_OK) begin
        if (!busy_possible) return $sformatf("command %s refused, model predicts OK", cmd.name());
        last_status = STATUS_BUSY;
        last_status_busy_allowed = 1'b0;
        return "";
      end
      if (!observed_error && predicted != STATUS_OK) begin
        return $sformatf("command %s accepted, model predicts %s", cmd.name(), predicted.name());
      end
      last_status = predicted;
      last_status_busy_allowed = observed_error && busy_possible;
      if (!observed_error) begin
        apply_command(cmd);
        if (cmd != CMD_MASK) update_may_run = 1'b1;
      end
      return "";
    endfunction

    // RULE STATUS CHECK
    function string check_rule_status(logic [31:0] value);
      if (value[3:0] == last_status) return "";
      if (last_status_busy_allowed && value[3:0] == STATUS_BUSY) return "";
      return $sformatf("RULE_STATUS %0d, model %s", value[3:0], last_status.name());
    endfunction

  endclass

endpackage
