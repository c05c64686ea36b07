// FORCED FILL SLOT
localparam int FillSlotRounds = 8;
localparam int FillSlotStream = 400;  // back-to-back hits behind each miss

// Every lookup of the stream takes the bank of the miss, so its fill gets no free slot and must
// wait for a forced one.
task automatic test_fill_slot();
  cal_frame_t warm   [2][$];
  cal_frame_t missing[$];
  int         set_fill[CACHE_SETS];
  longint     stalls;
  longint     stalls_max;
  setup_engine();
  load_masks(4);

  // Warm flows of each bank, at most two per set so that the misses evict nothing
  foreach (set_fill[set]) set_fill[set] = 0;
  while (warm[0].size() < 96 || warm[1].size() < 96) begin
    cal_frame_t frame;
    int set;
    frame = random_frame(20, 60);
    set   = model.cache_set(key_of(build(frame), 0));
    if (set_fill[set] < 2 && warm[set%2].size() < 96) begin
      set_fill[set]++;
      warm[set%2].push_back(frame);
    end
  end
  while (missing.size() < FillSlotRounds) begin
    cal_frame_t frame;
    int set;
    frame = random_frame(20, 60);
    set   = model.cache_set(key_of(build(frame), 0));
    if (set % 2 == missing.size() % 2 && set_fill[set] < CACHE_WAYS) begin
      set_fill[set]++;
      missing.push_back(frame);
    end
  end
  rules_from_frames(warm[0], 4, 24, 0);
  rules_from_frames(warm[1], 4, 24, 24);
  rules_from_frames(missing, 4, 8, 48);
  for (int bank = 0; bank < 2; bank++) begin
    foreach (warm[bank][index]) send_frame(warm[bank][index], 0, 0);
  end
  drain();
  wait_empty();
  clear_counters();

  stalls_max = 0;
  for (int round = 0; round < FillSlotRounds; round++) begin
    int bank;
    bank = round % 2;
    stalls = model.counts[COUNT_STALL];
    send_frame(missing[round], 0, 0);
    for (int packet = 0; packet < FillSlotStream; packet++) begin
      if (packet % 100 == 99) send_frame(missing[round], 0, 0);
      else send_frame(warm[bank][$urandom_range(warm[bank].size()-1)], 0, 0);
    end
    drain();
    stalls = model.counts[COUNT_STALL] - stalls;
    if (stalls > stalls_max) stalls_max = stalls;

    // The missed flow again, alone and in a short burst
    send_frame(missing[round], 0, 5);
    for (int packet = 0; packet < 4; packet++) send_frame(missing[round], 0, 0);
    drain();
    wait_empty();
    check_counters($sformatf("fill_slot_%0d", round), 1'b1);
  end
  check(model.counts[COUNT_MISS] == FillSlotRounds, $sformatf(
        "model shows %0d misses, expected one per round", model.counts[COUNT_MISS]));
  measure("fill_slot_stalls_max", $sformatf("%0d", stalls_max));
endtask
