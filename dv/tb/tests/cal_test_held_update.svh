// RESULT HELD ACROSS AN UPDATE
localparam int HeldUpdateRounds = 12;

function automatic bit held_cached(input cal_key_t key);
  int set;
  set = model.cache_set(key);
  for (int way = 0; way < CACHE_WAYS; way++) begin
    if (model.way_valid[set][way] && model.way_key[set][way] == key) return 1'b1;
  end
  return 1'b0;
endfunction

// Only one header is in flight, so no pre-update header is left before D and the commit need
// not wait for the result port.
task automatic test_held_update();
  cal_frame_t flows[$];
  int         used [$];
  int         free [$];
  int         held_commits;
  bit         error;
  setup_engine();
  load_masks(8);
  for (int index = 0; index < 32; index++) flows.push_back(random_frame(30, 50));
  for (int index = 0; index < 256; index++) free.push_back(index);
  for (int rule = 0; rule < 48; rule++) begin
    int position;
    position = $urandom_range(free.size() - 1);
    stage_rule(free[position], rule % 8, $urandom_range(65535), 16'h7000 + free[position],
               key_of(build(flows[rule%flows.size()]), 0));
    rule_command(CMD_INSERT, 1'b1, error);
    if (!error) begin
      used.push_back(free[position]);
      free.delete(position);
    end
  end
  foreach (flows[index]) send_frame(flows[index], 0, 0);
  drain();
  wait_empty();
  clear_counters();

  held_commits = 0;
  for (int round = 0; round < HeldUpdateRounds; round++) begin
    cal_frame_t    flow;
    cal_key_t      key;
    cal_key_t      value;
    cal_rule_ref_t best;
    int            position;
    int            group;
    int            priority_level;
    int            waited;

    // Every flow cached again, so that the held header is a hit
    foreach (flows[index]) send_frame(flows[index], 0, 0);
    drain();
    wait_empty();
    waited = 0;
    do begin
      flow = flows[$urandom_range(flows.size()-1)];
      key  = key_of(build(flow), 0);
      waited++;
    end while (!held_cached(key) && waited < 1000);
    check(held_cached(key), $sformatf("round %0d: no flow cached in the model", round));
    best = model.search(key);

    // One hit held in the result port
    u_res.set_hold(1'b1);
    send_frame(flow, 0, 0);
    waited = 0;
    while (!res_valid && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(res_valid, "held hit did not reach the result port");
    wait_cycles(4);

    // Insert above the flow's best rule, delete that rule, or insert an unrelated rule
    if (round % 3 == 1) begin
      position = $urandom_range(used.size() - 1);
      foreach (used[index]) if (!best.no_match && used[index] == int'(best.index)) position = index;
      reg_set(REG_RULE_INFO, {20'd0, 12'(used[position])});
      rule_command(CMD_DELETE, 1'b0, error);
    end else begin
      position = $urandom_range(free.size() - 1);
      if (round % 3 == 0) value = key;
      else value = key_of(build(random_frame(30, 50)), 0);
      do group = $urandom_range(7); while (model_duplicate(group, value));
      if (round % 3 == 0) priority_level = 65535;
      else priority_level = $urandom_range(65535);
      stage_rule(free[position], group, priority_level, 16'h7800 + free[position], value);
      rule_command(CMD_INSERT, 1'b0, error);
    end
    check(!error, $sformatf("round %0d: command refused", round));
    if (!error && round % 3 == 1) begin
      free.push_back(used[position]);
      used.delete(position);
    end else if (!error) begin
      used.push_back(free[position]);
      free.delete(position);
    end

    // The commit must come while the hit is still held
    wait_update();
    check(res_valid && !res_ready, $sformatf("round %0d: result port not held at commit", round));
    if (res_valid && !res_ready) held_commits++;

    // Post-update headers of the flow queue behind the held result
    for (int packet = 0; packet < 3; packet++) send_frame(flow, 0, 0);
    wait_cycles(20);
    u_res.set_hold(1'b0);
    drain();
    wait_empty();
  end
  check_counters("held_update", 1'b1);
  check(held_commits == HeldUpdateRounds, $sformatf(
        "%0d of %0d updates committed with the result held", held_commits, HeldUpdateRounds));
  measure("held_commits", $sformatf("%0d", held_commits));
  measure("update_cycles_max", $sformatf("%0d", update_cycles_max));
endtask
