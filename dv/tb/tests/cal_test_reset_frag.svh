// RESET WITH FRAGMENT SERIES, A CHANGED RSS COPY AND A CHANGED CACHE KEY
task automatic reset_frag_setup(input bit random_copy);
  wait_init();
  reg_set(REG_DEFAULT_ACTION, {16'd0, DefaultActionValue});
  reg_set(REG_EXCEPTION_ACTION, {16'd0, ExceptionActionValue});
  for (int port = 0; port < NUM_PORTS; port++) set_port(port, PROFILE_OUTER, RssAllFourTuple);
  reg_set(REG_FRAG_PRESCALE, 32'd15);
  reg_set(REG_FRAG_TIMEOUT, 32'd300);
  if (random_copy) random_rss();
  start_engine();
endtask

// Asserts rst_n at a random point of a cycle. A STATUS read and a shadow table read are put on
// the bus during reset, so they complete in the first cycles after it.
task automatic reset_frag_pulse(input int handle_base);
  logic [31:0] value;
  bit          error;
  int          waits;
  longint      edge_number;
  longint      status_ticket;
  longint      table_ticket;
  while (u_apb.busy) @(posedge clk);
  #($urandom_range(2 * ClockHalf - 1));
  rst_n = 1'b0;
  stall_cycles = 0;
  disable fork;
  u_hdr.flush();
  model.reset();
  reset_scoreboard(handle_base);
  frag_unclaim_all();
  u_res.set_hold(1'b0);
  status_ticket = u_apb.post(1'b0, REG_STATUS, '0, 4'b0000);
  table_ticket = u_apb.post(1'b0, REG_RSS_TABLE0 + 12'h7C, '0, 4'b0000);
  wait_cycles(3);
  check(!hdr_ready && !res_valid && !pready, "port open during reset");
  @(negedge clk);
  rst_n = 1'b1;
  reset_end_cycle = cycle;
  u_apb.collect(status_ticket, value, error, waits, edge_number);
  check(!error && value[2] && !value[3] && value[4] && !value[1], $sformatf(
        "STATUS 0x%08h in the first access after reset", value));
  u_apb.collect(table_ticket, value, error, waits, edge_number);
  check(!error && value == 32'h7F7E7D7C, $sformatf(
        "RSS_TABLE31 0x%08h in the first accesses after reset", value));
endtask

task automatic test_reset_frag();
  cal_frame_t     flows    [$];
  frag_datagram_t datagrams[$];
  bit             error;
  int             waiting_at_reset;
  reset_frag_setup(1'b1);
  waiting_at_reset = 0;
  for (int index = 0; index < 32; index++) flows.push_back(random_frame(40, 60));
  frag_rules(flows, 32);

  for (int round = 0; round < 6; round++) begin
    cal_frame_t crowd[$];
    int         handle_base;
    int         set;

    // A new cache key and a second RSS copy in some rounds
    if (round % 2 == 1) begin
      reg_set(REG_CTRL, 32'h0);
      drain();
      wait_empty();
      for (int word = 0; word < CACHE_KEY_WORDS; word++) begin
        reg_write(REG_CACHE_KEY0 + 12'(4 * word), $urandom(), error);
        check(!error, $sformatf("cache key word %0d refused while disabled and empty", word));
      end
      random_rss();
      reg_set(REG_RSS_TABLE0 + 12'h7C, $urandom());
      start_engine();
    end

    // Series with parked pieces, some with their first fragment, and other traffic
    datagrams.delete();
    if (round % 3 == 2) u_res.set_hold(1'b1);
    else u_res.set_ready_percent(round % 3 == 1 ? 60 : 100);
    for (int index = 0; index < 6; index++) begin
      datagrams.push_back(frag_split(flows[$urandom_range(flows.size()-1)], 1'b0, 0, 4));
    end
    fork
      begin
        foreach (datagrams[index]) begin
          frag_send(datagrams[index], 1, 0);
          frag_send(datagrams[index], 2, $urandom_range(3));
          if (index % 2 == 0) frag_send(datagrams[index], 0, 0);
          send_frame(flows[$urandom_range(flows.size()-1)], 0, 0);
        end
        for (int packet = 0; packet < 200; packet++) begin
          send_frame(flows[$urandom_range(flows.size()-1)], $urandom_range(1), $urandom_range(1));
        end
      end
    join_none
    wait_cycles(40 + $urandom_range(60));
    check(model.frag.open_waits() > 0, "no fragment waiting when reset fell");
    waiting_at_reset += model.frag.open_waits();
    handle_base = 2048;
    if (free_handles.size() != 0) handle_base = (free_handles[0] + 2048) % NumHandles;
    reset_frag_pulse(handle_base);

    // Reset values of the RSS copies and the cache key, seen through traffic
    reset_frag_setup(1'b0);
    load_masks(4);
    rules_from_frames(flows, 4, 16, 0);
    drain();
    clear_counters();
    set = $urandom_range(CACHE_SETS - 1);
    for (int index = 0; index < 6; index++) crowd.push_back(frame_in_set(set, 30));
    for (int pass = 0; pass < 3; pass++) begin
      foreach (crowd[index]) send_frame(crowd[index], 0, 0);
      foreach (flows[index]) send_frame(flows[index], 0, $urandom_range(1));
    end
    drain();

    // The series start again from nothing, parked pieces first
    u_res.set_ready_percent(round % 3 == 1 ? 60 : 100);
    foreach (datagrams[index]) begin
      frag_send(datagrams[index], 1, 0);
      frag_send(datagrams[index], 2, 0);
    end
    wait_cycles(20);
    foreach (datagrams[index]) frag_send(datagrams[index], 0, $urandom_range(2));
    foreach (datagrams[index]) frag_send(datagrams[index], 3, 0);
    frag_unclaim_all();
    drain();
    u_res.set_ready_percent(100);
    wait_empty();
    check_counters($sformatf("reset_frag_round%0d", round), 1'b1);
    check(model.counts[COUNT_EVICT] > 0, "the crowded set evicted nothing in the model");
  end
  measure("reset_frag_waiting_at_reset", $sformatf("%0d", waiting_at_reset));
  frag_report();
endtask
