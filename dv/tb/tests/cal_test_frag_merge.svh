// SERIES TIMEOUT WHILE THE FIRST FRAGMENT WAITS IN A MISS CHAIN
// An unfragmented header of the flow misses first, so the first fragment merges into its chain
// and the series tag waits in a merge pool slot.
task automatic test_frag_merge_timeout();
  cal_frame_t     flows    [$];
  frag_datagram_t datagrams[$];
  longint         start;
  longint         renewed;
  int             waited;
  frag_setup(15, 100);
  for (int index = 0; index < 32; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 64);
  clear_counters();

  // The MAC error frame fills the result port, so every miss stays in the tracker
  u_res.set_hold(1'b1);
  send(build(flows[31]), 0, 0, -1, 1'b1);
  for (int index = 0; index < 4; index++) begin
    frag_datagram_t datagram;
    datagram = frag_split(flows[index], 1'b0, 0, 4);
    send_frame(flows[index], 0, 0);
    frag_send(datagram, 1, 0);
    frag_send(datagram, 2, 0);
    frag_send(datagram, 0, 0);
    if (index % 2 == 1) send_frame(flows[index], 0, 0);
    datagrams.push_back(datagram);
  end
  frag_accepted(start);
  while (cycle < start + frag_lifetime() + 200) @(posedge clk);

  // Two datagrams get a later piece, which starts a new series. The other two are swept.
  frag_send(datagrams[0], 3, 0);
  frag_send(datagrams[3], 3, 0);
  frag_accepted(renewed);
  wait_cycles(200);
  u_res.set_hold(1'b0);

  waited = 0;
  while (model.outstanding > 2 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(100);
  check(model.outstanding == 2, $sformatf(
        "%0d headers open after the release, expected the 2 new pieces", model.outstanding));

  // The first fragments again, well inside the new lifetime
  check(cycle < renewed + frag_lifetime() / 2, "new series too close to its timeout");
  frag_send(datagrams[0], 0, 0);
  frag_send(datagrams[3], 0, 0);
  frag_unclaim_all();
  drain();
  while (cycle < start + 3 * frag_lifetime()) @(posedge clk);
  frag_finish("frag_merge_timeout");
  check(model.frag.timeouts_seen == 8, $sformatf(
        "%0d fragments timed out, 8 parked in expired series", model.frag.timeouts_seen));
endtask
