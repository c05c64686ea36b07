// SET CONFLICTS
task automatic test_set_conflict();
  cal_frame_t crowd      [$];
  cal_frame_t pending_set[$];
  cal_frame_t around     [$];
  int         target;
  setup_engine();
  load_masks(4);

  // Back-to-back misses to one cold set, more flows than ways
  target = $urandom_range(CACHE_SETS - 1);
  for (int index = 0; index < 12; index++) crowd.push_back(frame_in_set(target, 30));
  rules_from_frames(crowd, 4, 8, 0);
  drain();
  clear_counters();
  foreach (crowd[index]) send_frame(crowd[index], 0, 0);
  for (int round = 0; round < 6; round++) begin
    foreach (crowd[index]) send_frame(crowd[$urandom_range(crowd.size()-1)], 0, $urandom_range(2));
  end
  drain();
  wait_empty();
  check_counters("one_set", 1'b1);

  // Four pending fills in one set while results are held, then a fifth flow
  target = (target + 1 + $urandom_range(CACHE_SETS - 2)) % CACHE_SETS;
  for (int index = 0; index < 6; index++) pending_set.push_back(frame_in_set(target, 30));
  clear_counters();
  u_res.set_hold(1'b1);
  for (int index = 0; index < 4; index++) send_frame(pending_set[index], 0, 0);
  send_frame(pending_set[4], 0, 0);
  send_frame(pending_set[0], 0, 0);
  send_frame(pending_set[5], 0, 0);
  wait_cycles(300);
  u_res.set_hold(1'b0);
  drain();
  wait_empty();
  check_counters("pending_set", 1'b1);

  // Packets of one flow arriving around its fill, with random result backpressure
  clear_counters();
  u_res.set_ready_percent(60);
  for (int trial = 0; trial < 40; trial++) begin
    cal_frame_t frame;
    frame = random_frame(30, 50);
    send_frame(frame, 0, 0);
    for (int packet = 0; packet < 12; packet++) send_frame(frame, 0, $urandom_range(trial % 20));
    if (trial % 8 == 7) drain();
  end
  drain();
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("around_fill", 1'b1);

  // New cache hash key, refused while enabled and taken once disabled and empty
  begin
    bit error;
    reg_write(REG_CACHE_KEY0, $urandom(), error);
    check(error, "cache key write accepted while enabled");
    reg_set(REG_CTRL, 32'h0);
    wait_empty();
    for (int word = 0; word < CACHE_KEY_WORDS; word++) begin
      reg_write(REG_CACHE_KEY0 + 12'(4 * word), $urandom(), error);
      check(!error, $sformatf("cache key word %0d refused while disabled and empty", word));
    end
    start_engine();
    clear_counters();
    for (int packet = 0; packet < 400; packet++) begin
      cal_frame_t frame;
      if ($urandom_range(1) != 0) frame = crowd[$urandom_range(crowd.size() - 1)];
      else frame = pending_set[$urandom_range(pending_set.size() - 1)];
      send_frame(frame, 0, $urandom_range(1));
    end
    drain();
    wait_empty();
    check_counters("new_cache_key", 1'b1);
  end
endtask
