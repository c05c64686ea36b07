// RULE STORE RELOCATION
localparam int RelocateGroupFirst = 11;
localparam int RelocateGroups = 2;
localparam int RelocateBits = 80;  // IPv4 addresses and destination port
localparam int RelocateSyndrome = 2 * STORE_ROW_WIDTH;  // row A and row B bits of the hash
localparam int RelocateCatchAll = 4095;
localparam logic [15:0] RelocateCatchAllAction = 16'h50FF;

cal_frame_t relocate_base;
cal_frame_t relocate_flows[$];  // one flow per rule inserted
int relocate_index[$];  // rule index of each flow, -1 once deleted
int relocate_next_index;
logic [RelocateSyndrome-1:0] relocate_basis_vector[RelocateSyndrome];
logic [RelocateBits-1:0] relocate_basis_combination[RelocateSyndrome];
bit relocate_basis_valid[RelocateSyndrome];
bit relocate_row_taken[STORE_BANKS][STORE_ROWS];
bit relocate_traffic_on;
int relocate_found_checks;

function automatic int relocate_position(input int bit_index);
  if (bit_index < 16) return 40 + bit_index;  // destination port
  if (bit_index < 48) return 72 + bit_index - 16;  // destination address
  return 200 + bit_index - 48;  // source address
endfunction

function automatic cal_key_t relocate_key(input logic [RelocateBits-1:0] bits);
  cal_key_t key;
  key = '0;
  for (int bit_index = 0; bit_index < RelocateBits; bit_index++)
    key[relocate_position(bit_index)] = bits[bit_index];
  return key;
endfunction

function automatic logic [RelocateSyndrome-1:0] relocate_rows(input int row_a, input int row_b);
  return {STORE_ROW_WIDTH'(row_a), STORE_ROW_WIDTH'(row_b)};
endfunction

function automatic logic [RelocateSyndrome-1:0] relocate_syndrome(input cal_key_t value,
                                                                  input int group);
  logic [HASH_WIDTH-1:0] hash;
  hash = cal_model_store_hash(value, GROUP_WIDTH'(group));
  return relocate_rows(cal_model_store_row(hash, 0), cal_model_store_row(hash, 1));
endfunction

// The store hash is linear, so the row bits of a value are the XOR of one column per set bit.
// The columns are reduced to a basis that remembers which bits make up each vector.
function automatic void relocate_basis();
  foreach (relocate_basis_valid[row]) relocate_basis_valid[row] = 1'b0;
  for (int bit_index = 0; bit_index < RelocateBits; bit_index++) begin
    logic [RelocateSyndrome-1:0] vector;
    logic [RelocateBits-1:0] combination;
    vector = relocate_syndrome(relocate_key(RelocateBits'(1) << bit_index), 0) ^
        relocate_syndrome('0, 0);
    combination = RelocateBits'(1) << bit_index;
    for (int row = RelocateSyndrome - 1; row >= 0; row--) begin
      if (vector[row] && relocate_basis_valid[row]) begin
        vector ^= relocate_basis_vector[row];
        combination ^= relocate_basis_combination[row];
      end
    end
    for (int row = RelocateSyndrome - 1; row >= 0; row--) begin
      if (vector[row]) begin
        relocate_basis_valid[row] = 1'b1;
        relocate_basis_vector[row] = vector;
        relocate_basis_combination[row] = combination;
        break;
      end
    end
  end
endfunction

// A random value of the group whose rows are the given ones
function automatic logic [RelocateBits-1:0] relocate_value(input int group, input int row_a,
                                                          input int row_b);
  logic [RelocateBits-1:0] bits;
  logic [RelocateSyndrome-1:0] error;
  bits = {16'($urandom()), $urandom(), $urandom()};
  error = relocate_rows(row_a, row_b) ^ relocate_syndrome(relocate_key(bits), group);
  for (int row = RelocateSyndrome - 1; row >= 0; row--) begin
    if (error[row] && relocate_basis_valid[row]) begin
      error ^= relocate_basis_vector[row];
      bits ^= relocate_basis_combination[row];
    end
  end
  check(relocate_syndrome(relocate_key(bits), group) == relocate_rows(row_a, row_b), $sformatf(
        "no value of group %0d for rows %0d and %0d", group, row_a, row_b));
  return bits;
endfunction

function automatic cal_frame_t relocate_frame(input logic [RelocateBits-1:0] bits);
  cal_frame_t frame;
  frame = relocate_base;
  frame.outer.dst_port = bits[15:0];
  frame.outer.dst_addr[31:0] = bits[47:16];
  frame.outer.src_addr[31:0] = bits[79:48];
  frame.outer.src_port = 16'($urandom_range(65535, 1024));
  return frame;
endfunction

// A row that the model holds empty and that no earlier round used
function automatic int relocate_row(input int bank);
  int row;
  do begin
    row = $urandom_range(STORE_ROWS - 1);
  end while (relocate_row_taken[bank][row] || model.store_count(bank, row) != 0);
  relocate_row_taken[bank][row] = 1'b1;
  return row;
endfunction

// Inserts a rule of a random group with the given rows. The construction fixes how many
// moves the model needs, so a different count means the rows were not built as intended.
task automatic relocate_insert(input int row_a, input int row_b, input int moves,
                               output int position);
  logic [RelocateBits-1:0] bits;
  cal_frame_t frame;
  int group;
  int index;
  bit error;
  group = RelocateGroupFirst + $urandom_range(RelocateGroups - 1);
  bits = relocate_value(group, row_a, row_b);
  frame = relocate_frame(bits);
  check((key_of(build(frame), 0) & model.group_mask[group]) == relocate_key(bits),
        "relocation flow key differs from its rule value");
  index = relocate_next_index++;
  stage_rule(index, group, $urandom_range(65535, 1000), 16'h8000 + index, relocate_key(bits));
  rule_command(CMD_INSERT, 1'b1, error);
  check(!error, $sformatf("insert of rule %0d to rows %0d and %0d refused", index, row_a, row_b));
  check(model.store_last_moves == moves, $sformatf(
        "rule %0d: model placement took %0d moves, built for %0d", index,
        model.store_last_moves, moves));
  position = relocate_flows.size();
  relocate_flows.push_back(frame);
  relocate_index.push_back(index);
endtask

task automatic relocate_delete(input int position);
  bit error;
  rule_delete(relocate_index[position], error);
  check(!error, $sformatf("delete of rule %0d refused", relocate_index[position]));
  relocate_index[position] = -1;
endtask

// One header of every flow with a new source port, so that it misses the cache and searches
// the store. A flow must find its own rule while the rule is stored, and the catch-all after.
task automatic relocate_check_flows();
  foreach (relocate_flows[position]) begin
    cal_frame_t frame;
    cal_rule_ref_t best;
    frame = relocate_flows[position];
    frame.outer.src_port = 16'($urandom_range(65535, 1024));
    best = model.search(key_of(build(frame), 0));
    if (relocate_index[position] >= 0) begin
      check(!best.no_match && int'(best.index) == relocate_index[position], $sformatf(
            "flow of rule %0d is not matched by it in the model", relocate_index[position]));
    end else begin
      check(!best.no_match && int'(best.index) == RelocateCatchAll, $sformatf(
            "flow of a deleted rule is not matched by the catch-all in the model"));
    end
    send_frame(frame, 0, 0);
    relocate_found_checks++;
  end
endtask

// Rule flows with new or repeated source ports, and line-rate bursts with short gaps
task automatic relocate_traffic();
  int packet;
  packet = 0;
  while (relocate_traffic_on) begin
    cal_frame_t frame;
    int draw;
    draw = $urandom_range(9);
    if (relocate_flows.size() == 0 || draw == 0) begin
      frame = random_frame(0, 100);
    end else begin
      frame = relocate_flows[$urandom_range(relocate_flows.size() - 1)];
      if ($urandom_range(1) == 0) frame.outer.src_port = 16'($urandom_range(65535, 1024));
    end
    // The round sends through the same queue, and a waiting send that wakes in the same cycle
    // as this one can lose every time. This thread keeps the queue short to let it in.
    while (u_hdr.items.size() > 4) @(posedge clk);
    send_frame(frame, 0, (packet % 31 == 30) ? 9 : 0);
    packet++;
  end
endtask

// One round on fresh rows. Saturated rows A1 and B1 hold four rules whose other rows are each
// other, so they stay full whichever way the ties between them fall. Every later insert meets
// a full row or rows of unequal occupancy, so its row is forced, and X and Y find both their
// rows full with exactly one relocation path, of one and of two moves.
task automatic relocate_round();
  int a1;
  int a2;
  int a3;
  int a4;
  int b1;
  int b3;
  int b4;
  int ties;
  int position;
  int r;
  int x;
  int u;
  int t;
  int y;
  a1 = relocate_row(0);
  a2 = relocate_row(0);
  a3 = relocate_row(0);
  a4 = relocate_row(0);
  b1 = relocate_row(1);
  b3 = relocate_row(1);
  b4 = relocate_row(1);
  ties = model.store_ties;

  // Rows A1 and B1 full
  for (int rule = 0; rule < 4; rule++) relocate_insert(a1, b1, 0, position);
  check(model.store_ties == ties + 2, "saturating inserts did not tie twice in the model");

  // One move: r leaves A2 for B3
  relocate_insert(a1, b3, 0, position);
  relocate_insert(a2, b3, 0, r);
  relocate_insert(a2, b1, 0, position);
  relocate_insert(a2, b1, 1, x);
  relocate_check_flows();

  // Two moves: u leaves B4 for A4, then t leaves A3 for B4
  relocate_insert(a4, b1, 0, position);
  relocate_insert(a4, b4, 0, u);
  relocate_insert(a1, b4, 0, position);
  relocate_insert(a3, b4, 0, t);
  relocate_insert(a3, b1, 0, position);
  relocate_insert(a3, b1, 2, y);
  relocate_check_flows();

  // Deletes of the moved rules find them at their new slots
  relocate_delete(r);
  relocate_delete(u);
  relocate_delete(t);
  relocate_check_flows();

  // New rules into the freed slots, in an order that keeps every row forced
  relocate_insert(a3, b4, 0, position);
  relocate_insert(a4, b4, 0, position);
  relocate_insert(a2, b3, 0, position);
  relocate_check_flows();
  check(model.store_ties == ties + 2, "a round insert met rows of equal occupancy in the model");
endtask

task automatic test_relocate();
  int rounds;
  bit error;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 5;
  setup_engine();
  for (int group = RelocateGroupFirst; group < RelocateGroupFirst + RelocateGroups; group++)
    group_mask(group, relocate_key('1));
  group_mask(0, low_prefix_mask(0, 0, 0, 0, 1, 0));
  relocate_base = random_frame(0, 100);
  relocate_basis();
  relocate_next_index = 16;
  relocate_found_checks = 0;
  model.table_full_placed = 1'b1;

  // A catch-all rule of low priority, so that a lost rule shows as its action
  stage_rule(RelocateCatchAll, 0, 0, RelocateCatchAllAction, key_of(build(relocate_base), 0));
  rule_command(CMD_INSERT, 1'b1, error);
  check(!error, "catch-all rule refused");

  relocate_traffic_on = 1'b1;
  u_res.set_ready_percent(90);
  fork
    relocate_traffic();
    begin
      for (int round = 0; round < rounds; round++) begin
        relocate_round();
        $display("relocate: round %0d, %0d inserts moved rules", round + 1,
                 model.store_moved_inserts);
      end
      relocate_traffic_on = 1'b0;
    end
  join
  u_res.set_ready_percent(100);
  drain();
  wait_empty();
  check_counters("relocate", 1'b0);
  check(model.store_moved_inserts == 2 * rounds && model.store_moves == 3 * rounds, $sformatf(
        "model placement moved rules for %0d inserts, %0d moves", model.store_moved_inserts,
        model.store_moves));
  check(model.store_unplaced == 0 && model.table_full_seen == 0, $sformatf(
        "%0d inserts accepted without a slot in the model, %0d refused as full",
        model.store_unplaced, model.table_full_seen));
  measure("relocate_inserts_moved", $sformatf("%0d", model.store_moved_inserts));
  measure("relocate_rules_moved", $sformatf("%0d", model.store_moves));
  measure("relocate_found_checks", $sformatf("%0d", relocate_found_checks));
  measure("update_cycles_max", $sformatf("%0d", update_cycles_max));
endtask
