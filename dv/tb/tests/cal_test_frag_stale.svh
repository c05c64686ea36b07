// RESERVED ENTRIES WHILE FIRST FRAGMENTS WAIT
// The result port is held with a MAC error result offered, so no first fragment's result can
// enter the port register. Two first fragments miss and reserve their entries, their series
// time out, and the other two ways of the set take new series again and again. A third new
// series finds the set full. Once the port is released, the late write-backs must reach none
// of the new series, whose pieces stay parked until they time out.
task automatic test_frag_stale_wb();
  cal_frame_t     flows[$];
  frag_datagram_t stale[$];
  frag_datagram_t fresh[$];
  string          message;
  int             rounds;
  int             churns;
  int             handle;
  int             set;
  longint         start;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
  if (!$value$plusargs("churns=%d", churns)) churns = 4;
  frag_setup(3, 40);
  for (int index = 0; index < 64; index++) flows.push_back(random_frame(30, 60));
  frag_rules(flows, 64);
  clear_counters();

  for (int round = 0; round < rounds; round++) begin
    cal_frame_t first_flows[2];
    frag_datagram_t probe;

    // Hold the port behind a MAC error result
    drain();
    u_res.set_hold(1'b1);
    wait_cycles(2);
    handle = free_handles[0];
    send(build(flows[63]), 0, 0, -1, 1'b1);
    while (!(res_valid && res_handle == HANDLE_WIDTH'(handle))) @(posedge clk);
    model.frag.freeze();

    // Two first fragments of fresh flows miss, each behind a parked piece
    set = $urandom_range(FRAG_SETS - 1);
    stale.delete();
    for (int index = 0; index < 2; index++) begin
      frag_datagram_t datagram;
      first_flows[index] = random_frame(30, 60);
      datagram = frag_in_set(frag_split(first_flows[index], 1'b0, 0, 3), set);
      frag_send(datagram, 1, 0);
      frag_send(datagram, 0, 0);
      stale.push_back(datagram);
    end
    frag_accepted(start);
    while (cycle < start + frag_lifetime() + CAL_FRAG_SWEEP_BOUND) @(posedge clk);

    // New series in the two free ways, each left to time out before the next pair
    for (int churn = 0; churn < churns; churn++) begin
      fresh.delete();
      for (int index = 0; index < 2; index++) begin
        frag_datagram_t datagram;
        datagram = frag_in_set(frag_split(flows[$urandom_range(62)], 1'b0, 0, 4), set);
        frag_send(datagram, 1 + index, 0);
        fresh.push_back(datagram);
      end
      frag_accepted(start);
      if (churn == churns - 1) break;
      while (cycle < start + frag_lifetime() + CAL_FRAG_SWEEP_BOUND) @(posedge clk);
    end

    // The set is full with two live series and two reserved entries
    probe = frag_in_set(frag_split(flows[$urandom_range(62)], 1'b0, 0, 3), set);
    frag_send(probe, 2, 0);
    frag_send(fresh[0], 3, 0);
    frag_accepted(start);
    wait_cycles(200);
    message = model.frag.unfreeze(cycle);
    check(message == "", message);
    u_res.set_hold(1'b0);
    frag_unclaim_all();
    drain();
  end
  frag_finish("frag_stale_wb");
  measure("frag_reserved_full", $sformatf("%0d", model.frag.reserved_full));
  check(model.frag.reserved_full == rounds, $sformatf(
        "%0d FRAG_SET_FULL predicted beside a reserved entry, %0d rounds", model.frag.reserved_full,
        rounds));
  check(model.frag.timeouts_seen == rounds * (2 + 2 * churns + 1), $sformatf(
        "%0d fragments timed out", model.frag.timeouts_seen));
endtask
