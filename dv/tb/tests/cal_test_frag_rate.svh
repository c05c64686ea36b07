// SUSTAINED FRAGMENT RATE
// Two-fragment datagrams of warm flows, so every first fragment hits. Each datagram is a new
// series in a set with a free way, and both pieces go back to back.
task automatic frag_rate_phase(input string name, input cal_frame_t flows[$], input int count,
                               input int run, input int idle);
  longint hits_before;
  longint exceptions_before;
  longint start;
  int     sent;
  drain();
  clear_counters();
  hits_before = model.counts[COUNT_HIT];
  exceptions_before = model.counts[COUNT_EXCEPTION];
  sent = 0;
  start = cycle;
  for (int index = 0; index < count; index++) begin
    frag_datagram_t datagram;
    datagram.frame = flows[$urandom_range(flows.size()-1)];
    datagram.inner = 1'b0;
    datagram.port = 0;
    datagram.set = frag_place(datagram.frame, 1'b0, 0, FRAG_WAYS - 1);
    datagram.claim = frag_claim(datagram.set);
    datagram.offsets = '{0, 6};
    datagram.payloads = '{48, 48};
    for (int piece = 0; piece < 2; piece++) begin
      int gap;
      gap = (run > 0 && sent % run == 0 && sent != 0) ? idle : 0;
      frag_send(datagram, piece, gap);
      sent++;
    end
    frag_unclaim(datagram.claim);
  end
  drain();
  measure($sformatf("frag_rate_cycles_%s", name), $sformatf("%0d", cycle - start));
  measure($sformatf("frag_rate_stall_cycles_%s", name), $sformatf("%0d", stall_cycles));
  measure($sformatf("frag_rate_headers_%s", name), $sformatf("%0d", sent));
  check(model.counts[COUNT_HIT] - hits_before == count, $sformatf(
        "%s: model shows %0d first fragment hits of %0d", name, model.counts[COUNT_HIT] - hits_before,
        count));
  check(model.counts[COUNT_EXCEPTION] == exceptions_before, $sformatf(
        "%s: %0d exceptions", name, model.counts[COUNT_EXCEPTION] - exceptions_before));
  check_counters(name, 1'b1);
endtask

task automatic test_frag_rate();
  cal_frame_t flows   [$];
  int         set_fill[CACHE_SETS];
  int         datagrams;
  if (!$value$plusargs("datagrams=%d", datagrams)) datagrams = 2000;
  frag_setup(383, 1000);
  load_masks(4);

  // Flows that fit the cache together
  foreach (set_fill[set]) set_fill[set] = 0;
  while (flows.size() < 256) begin
    cal_frame_t frame;
    int set;
    frame = random_frame(30, 60);
    set   = model.cache_set(key_of(build(frame), 0));
    if (set_fill[set] < CACHE_WAYS) begin
      set_fill[set]++;
      flows.push_back(frame);
    end
  end
  rules_from_frames(flows, 4, 64, 0);

  // Warm the cache
  foreach (flows[index]) send_frame(flows[index], 0, 0);
  drain();
  wait_empty();
  u_res.set_ready_percent(100);

  // 64-byte frames at 297.6 Mpps take 31 of every 40 cycles
  frag_rate_phase("rate_77", flows, datagrams, 31, 9);
  frag_rate_phase("rate_100", flows, datagrams, 0, 0);
  frag_report();
endtask
