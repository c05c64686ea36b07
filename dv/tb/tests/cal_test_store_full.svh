// RULE STORE FULL
localparam int StoreFullGroup = 9;
localparam int StoreFullBits = 96;  // IPv4 addresses and both ports
localparam int StoreFullRules = 6;

// Toeplitz hash of the rule store from its definition, with the store's fixed key
function automatic logic [HASH_WIDTH-1:0] store_hash(input cal_key_t value,
                                                     input logic [GROUP_WIDTH-1:0] group);
  logic [cal_search_pkg::STORE_HASH_INPUT_WIDTH-1:0] hash_input;
  logic [HASH_WIDTH-1:0] hash;
  hash_input = {value, group};
  hash = '0;
  for (int position = 0; position < cal_search_pkg::STORE_HASH_INPUT_WIDTH; position++) begin
    if (hash_input[cal_search_pkg::STORE_HASH_INPUT_WIDTH-1-position]) begin
      for (int offset = 0; offset < HASH_WIDTH; offset++) begin
        hash[HASH_WIDTH-1-offset] ^= cal_search_pkg::STORE_HASH_KEY[
            cal_search_pkg::STORE_HASH_KEY_WIDTH-1-position-offset];
      end
    end
  end
  return hash;
endfunction

// Key bits of the IPv4 addresses and ports
function automatic int store_full_position(input int bit_index);
  if (bit_index < 16) return 40 + bit_index;  // destination port
  if (bit_index < 32) return 56 + bit_index - 16;  // source port
  if (bit_index < 64) return 72 + bit_index - 32;  // destination address
  return 200 + bit_index - 64;  // source address
endfunction

function automatic cal_key_t store_full_mask();
  cal_key_t mask;
  mask = '0;
  for (int bit_index = 0; bit_index < StoreFullBits; bit_index++)
    mask[store_full_position(bit_index)] = 1'b1;
  return mask;
endfunction

function automatic cal_frame_t store_full_flip(input cal_frame_t frame,
                                               input logic [StoreFullBits-1:0] flips);
  frame.outer.dst_port ^= flips[15:0];
  frame.outer.src_port ^= flips[31:16];
  frame.outer.dst_addr[31:0] ^= flips[63:32];
  frame.outer.src_addr[31:0] ^= flips[95:64];
  return frame;
endfunction

// Flips that leave the whole store hash unchanged. The hash is linear, so these are the null
// space of its columns, found by elimination in random column order.
function automatic void store_full_kernel(output logic [StoreFullBits-1:0] kernel[$]);
  logic [HASH_WIDTH-1:0] basis_vector[HASH_WIDTH];
  logic [StoreFullBits-1:0] basis_combination[HASH_WIDTH];
  bit basis_valid[HASH_WIDTH];
  int order[$];
  kernel.delete();
  foreach (basis_valid[row]) basis_valid[row] = 1'b0;
  for (int bit_index = 0; bit_index < StoreFullBits; bit_index++) order.push_back(bit_index);
  for (int position = order.size() - 1; position > 0; position--) begin
    int other;
    int value;
    other = $urandom_range(position);
    value = order[position];
    order[position] = order[other];
    order[other] = value;
  end
  foreach (order[position]) begin
    cal_key_t single;
    logic [HASH_WIDTH-1:0] vector;
    logic [StoreFullBits-1:0] combination;
    single = '0;
    single[store_full_position(order[position])] = 1'b1;
    vector = store_hash(single, '0);
    combination = '0;
    combination[order[position]] = 1'b1;
    for (int row = HASH_WIDTH - 1; row >= 0; row--) begin
      if (vector[row] && basis_valid[row]) begin
        vector ^= basis_vector[row];
        combination ^= basis_combination[row];
      end
    end
    if (vector == '0) begin
      kernel.push_back(combination);
    end else begin
      for (int row = HASH_WIDTH - 1; row >= 0; row--) begin
        if (vector[row]) begin
          basis_valid[row] = 1'b1;
          basis_vector[row] = vector;
          basis_combination[row] = combination;
          break;
        end
      end
    end
  end
endfunction

task automatic store_full_traffic(input cal_frame_t flows[$], input int repeats);
  for (int round = 0; round < repeats; round++) begin
    foreach (flows[index]) send_frame(flows[index], 0, $urandom_range(2));
  end
  drain();
endtask

// Six rules of one group share both candidate rows. Two rows of two slots hold four of them,
// and relocation cannot help because every resident's other row is the same full row.
task automatic test_store_full();
  cal_frame_t flows[$];
  cal_frame_t base;
  logic [StoreFullBits-1:0] kernel[$];
  cal_key_t mask;
  int indices[StoreFullRules];
  int expected_refusals;
  bit error;

  setup_engine();
  mask = store_full_mask();
  group_mask(StoreFullGroup, mask);
  group_mask(0, low_prefix_mask(0, 0, 0, 0, 1, 0));

  // A catch-all rule of low priority, so that a lost rule shows as its action
  stage_rule(4095, 0, 1, 16'h50FF, key_of(build(random_frame(0, 100)), 0));
  rule_command(CMD_INSERT, 1'b1, error);
  check(!error, "catch-all rule refused");

  // Flows whose masked keys differ by null-space patterns
  do begin
    base = default_frame();
    base.outer = random_level(0, 100);
  end while (base.outer.protocol != 8'd6);
  store_full_kernel(kernel);
  check(kernel.size() >= StoreFullRules, $sformatf("null space of %0d patterns", kernel.size()));
  flows.push_back(base);
  for (int rule = 1; rule < StoreFullRules; rule++) begin
    flows.push_back(store_full_flip(base, kernel[rule]));
  end
  foreach (flows[rule]) begin
    check(store_hash(key_of(build(flows[rule]), 0) & mask, StoreFullGroup) ==
          store_hash(key_of(build(flows[0]), 0) & mask, StoreFullGroup), $sformatf(
          "flow %0d does not share the store rows", rule));
    indices[rule] = 64 * rule + $urandom_range(63);
  end
  store_full_traffic(flows, 2);
  clear_counters();

  // Four rules fill both rows
  for (int rule = 0; rule < 4; rule++) begin
    stage_rule(indices[rule], StoreFullGroup, 1000 + rule, 16'h5000 + rule,
               key_of(build(flows[rule]), 0));
    rule_command(CMD_INSERT, 1'b1, error);
    check(!error, $sformatf("insert %0d into rows with free slots refused", rule));
  end
  store_full_traffic(flows, 3);

  // Two more find no slot
  model.table_full_possible = 1'b1;
  expected_refusals = 0;
  for (int rule = 4; rule < StoreFullRules; rule++) begin
    stage_rule(indices[rule], StoreFullGroup, 60000, 16'h5000 + rule,
               key_of(build(flows[rule]), 0));
    rule_command(CMD_INSERT, 1'b1, error);
    expected_refusals++;
    check(error && model.table_full_seen == expected_refusals, $sformatf(
          "insert %0d into full rows: pslverr %0d, %0d refused as full", rule, error,
          model.table_full_seen));
    store_full_traffic(flows, 2);
  end
  model.table_full_possible = 1'b0;

  // A delete frees a slot, so the refused rule now fits
  rule_delete(indices[1], error);
  check(!error, "delete in the full rows refused");
  store_full_traffic(flows, 2);
  stage_rule(indices[4], StoreFullGroup, 60000, 16'h5004, key_of(build(flows[4]), 0));
  rule_command(CMD_INSERT, 1'b1, error);
  check(!error, "insert after a delete in the full rows refused");
  store_full_traffic(flows, 3);

  // Full again
  model.table_full_possible = 1'b1;
  stage_rule(indices[5], StoreFullGroup, 60000, 16'h5005, key_of(build(flows[5]), 0));
  rule_command(CMD_INSERT, 1'b1, error);
  expected_refusals++;
  check(error && model.table_full_seen == expected_refusals, $sformatf(
        "insert into rows full again: pslverr %0d, %0d refused as full", error,
        model.table_full_seen));
  model.table_full_possible = 1'b0;
  store_full_traffic(flows, 2);

  wait_empty();
  check_counters("store_full", 1'b1);
  measure("rules_refused_full", $sformatf("%0d", model.table_full_seen));
endtask
