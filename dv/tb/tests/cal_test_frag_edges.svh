// EMPTY RANGES INSIDE AND AT THE EDGE OF RECORDED RANGES
// Short ticks keep each case well inside the lifetime and the rounds short.
localparam int FragEdgePrescale = 3;
localparam int FragEdgeTimeout = 150;

task automatic test_frag_empty_ranges();
  cal_frame_t     flows[$];
  frag_datagram_t datagram;
  int             empty_offset;
  frag_setup(FragEdgePrescale, FragEdgeTimeout);
  for (int index = 0; index < 8; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 16);
  clear_counters();

  for (int round = 0; round < 2; round++) begin
    u_res.set_ready_percent(round == 0 ? 100 : 50);

    // Held empty ranges, then a piece around one, and pieces that end or start at them
    datagram = frag_split(flows[0+4*round], 1'b0, 0, 4);
    empty_offset = datagram.offsets[1] + 2;
    frag_probe(frag_cut(datagram, empty_offset, 0, 1'b1), 0, EXC_NONE, 1'b1, "empty range");
    frag_probe(frag_bytes(datagram, 1), 0, EXC_FRAG_OVERLAP, 1'b0, "piece around an empty range");
    frag_probe(frag_cut(datagram, datagram.offsets[1], 16, 1'b1), 0, EXC_NONE, 1'b1,
               "piece ending at an empty range");
    frag_probe(frag_cut(datagram, empty_offset, datagram.payloads[1] - 16, 1'b1), 0, EXC_NONE, 1'b1,
               "rest of the piece");
    empty_offset = datagram.offsets[2] + 2;
    frag_probe(frag_cut(datagram, empty_offset, 0, 1'b1), 0, EXC_NONE, 1'b1, "second empty range");
    frag_probe(frag_cut(datagram, empty_offset, datagram.payloads[2] - 16, 1'b1), 0, EXC_NONE, 1'b1,
               "piece starting at an empty range");
    frag_probe(frag_cut(datagram, datagram.offsets[2], 16, 1'b1), 0, EXC_NONE, 1'b1,
               "start of the piece");
    frag_send(datagram, 3, 0);
    frag_send(datagram, 0, 0);
    frag_rules_round_end();

    // A recorded range, then empty ranges inside it and at its edges
    datagram = frag_split(flows[1+4*round], 1'b0, 0, 4);
    frag_probe(frag_bytes(datagram, 1), 0, EXC_NONE, 1'b1, "piece");
    frag_probe(frag_cut(datagram, datagram.offsets[1] + 2, 0, 1'b1), 0, EXC_FRAG_OVERLAP, 1'b0,
               "empty range inside a piece");
    frag_probe(frag_cut(datagram, datagram.offsets[1], 0, 1'b1), 0, EXC_NONE, 1'b1,
               "empty range at the start of a piece");
    frag_probe(frag_cut(datagram, datagram.offsets[2], 0, 1'b1), 0, EXC_NONE, 1'b1,
               "empty range at the end of a piece");
    frag_probe(frag_bytes(datagram, 3), 0, EXC_NONE, 1'b1, "last piece");
    frag_probe(frag_cut(datagram, datagram.offsets[3] + 1, 0, 1'b1), 0, EXC_FRAG_OVERLAP, 1'b0,
               "empty range inside the last piece");
    frag_probe(frag_cut(datagram, datagram.offsets[1] + 2, 0, 1'b1), 2, EXC_FRAG_OVERLAP, 1'b0,
               "empty range inside a piece again");
    frag_send(datagram, 2, 0);
    frag_send(datagram, 0, 0);
    frag_rules_round_end();

    // Empty ranges where the first and the last fragment will lie, then both fragments whole and
    // cut at the empty range. The first fragment's 32 bytes hold the TCP or UDP header.
    datagram = frag_split(flows[2+4*round], 1'b0, 0, 4);
    frag_probe(frag_cut(datagram, 4, 0, 1'b1), 0, EXC_NONE, 1'b1, "empty range in the first piece");
    frag_probe(frag_cut(datagram, datagram.offsets[3] + 1, 0, 1'b1), 0, EXC_NONE, 1'b1,
               "empty range in the last piece");
    frag_probe(frag_bytes(datagram, 0), 0, EXC_FRAG_OVERLAP, 1'b0,
               "first fragment around an empty range");
    frag_probe(frag_bytes(datagram, 3), 0, EXC_FRAG_OVERLAP, 1'b0,
               "last fragment around an empty range");
    frag_probe(frag_cut(datagram, 0, 32, 1'b1), 0, EXC_NONE, 1'b0,
               "first fragment ending at an empty range");
    frag_probe(frag_cut(datagram, 4, datagram.payloads[0] - 32, 1'b1), 0, EXC_NONE, 1'b1,
               "rest of the first piece");
    frag_probe(frag_cut(datagram, datagram.offsets[3] + 1, datagram.payloads[3] - 8, 1'b0), 0,
               EXC_NONE, 1'b1, "last fragment starting at an empty range");
    frag_probe(frag_cut(datagram, datagram.offsets[3], 8, 1'b1), 0, EXC_NONE, 1'b1,
               "start of the last piece");
    frag_send(datagram, 1, 0);
    frag_send(datagram, 2, 0);
    frag_rules_round_end();
  end
  frag_finish("frag_empty_ranges");
endtask

// EXPIRED SERIES AT A LOOKUP OF ANOTHER KEY
// A set that the model sees empty and that no earlier case used.
function automatic int frag_unused_set(inout int used[$]);
  int set;
  int sure;
  int maybe;
  int found[$];
  forever begin
    set = $urandom_range(FRAG_SETS - 1);
    model.frag.set_load(set, cycle, sure, maybe);
    found = used.find_first_index(item) with (item == set);
    if (sure + maybe + frag_claimed(set) == 0 && found.size() == 0) break;
  end
  used.push_back(set);
  return set;
endfunction

// First cycle from which the model takes a series allocated by the given cycle as expired.
function automatic longint frag_expired_from(input longint allocated);
  return allocated + (longint'(model.frag_timeout) + 1) * (longint'(model.frag_prescale) + 1) +
      CAL_FRAG_EDGE_MARGIN;
endfunction

function automatic frag_datagram_t frag_new_in_set(input cal_frame_t flows[$], input int set);
  return frag_in_set(frag_split(flows[$urandom_range(flows.size()-2)], 1'b0, 0, 4), set);
endfunction

// Every way of a set holds an expired series of another key, then a first fragment, three
// pieces of new series and a fifth new series come. The expired series are not live, so the
// first four take the ways and only the fifth gets FRAG_SET_FULL. The new series expire in turn
// and the next round finds them. Their lookup should come before the sweep frees them, so it
// comes as soon as the model can take them as expired, and the test counts the rounds in which
// every old parked piece was still open when the first fragment was accepted. Then the same with
// the result port held behind a MAC error result, so that one way stays reserved by a first
// fragment whose series expired.
task automatic test_frag_expired_ways();
  cal_frame_t     flows[$];
  frag_datagram_t old_series[$];
  frag_datagram_t new_series[$];
  frag_datagram_t extra;
  int             used_sets[$];
  int             old_handles[$];
  int             first_handle;
  int             set;
  int             chains;
  int             rounds;
  int             still_parked;
  int             unswept_rounds;
  int             old_pieces;
  int             open_pieces;
  longint         start;
  string          message;
  if (!$value$plusargs("chains=%d", chains)) chains = 2;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
  frag_setup(FragEdgePrescale, FragEdgeTimeout);
  for (int index = 0; index < 64; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 64);
  clear_counters();
  unswept_rounds = 0;
  old_pieces = 0;
  open_pieces = 0;

  // Port always ready, so every timed-out piece must leave soon after its series is freed
  u_res.set_ready_percent(100);
  model.frag.sweep_checked = 1'b1;
  for (int chain = 0; chain < chains; chain++) begin
    set = frag_unused_set(used_sets);
    for (int index = 0; index < 4; index++) begin
      extra = frag_new_in_set(flows, set);
      frag_probe(frag_bytes(extra, 1), 0, EXC_NONE, 1'b1, "piece of a series that expires");
    end
    old_handles = frag_probe_handle;
    frag_probe_check();
    start = cycle;

    for (int round = 0; round < rounds; round++) begin
      while (cycle < frag_expired_from(start)) @(posedge clk);
      new_series.delete();
      for (int index = 0; index < 5; index++) new_series.push_back(frag_new_in_set(flows, set));
      frag_probe(frag_bytes(new_series[0], 0), 0, EXC_NONE, 1'b0,
                 "first fragment in a set of expired series");
      frag_probe(frag_bytes(new_series[0], 2), 0, EXC_NONE, 1'b1, "piece of that first fragment");
      for (int index = 1; index < 4; index++) begin
        frag_probe(frag_bytes(new_series[index], 1), 0, EXC_NONE, 1'b1, "series in a freed way");
      end
      frag_probe(frag_bytes(new_series[4], 1), 0, EXC_FRAG_SET_FULL, 1'b0, "fifth series");

      // Old pieces still parked when the first fragment was accepted
      first_handle = frag_probe_handle[0];
      while (!handle_open[first_handle]) @(posedge clk);
      still_parked = 0;
      foreach (old_handles[index]) begin
        if (handle_open[old_handles[index]]) still_parked++;
      end
      old_pieces += old_handles.size();
      open_pieces += still_parked;
      if (still_parked == old_handles.size()) unswept_rounds++;

      // The pieces of the three new series without a first fragment are the next old pieces
      old_handles = frag_probe_handle[2:4];
      frag_probe_check();
      start = cycle;
    end
    frag_unclaim_all();
    drain();
  end
  model.frag.sweep_checked = 1'b0;

  // One way reserved by a held first fragment whose series expired, three expired series beside it
  for (int round = 0; round < 2; round++) begin
    int handle;
    drain();
    u_res.set_hold(1'b1);
    wait_cycles(2);
    handle = free_handles[0];
    send(build(flows[63]), 0, 0, -1, 1'b1);
    while (!(res_valid && res_handle == HANDLE_WIDTH'(handle))) @(posedge clk);
    model.frag.freeze();

    // First fragments of fresh flows miss and wait in the miss tracker, off the pipeline
    set = frag_unused_set(used_sets);
    old_series.delete();
    old_series.push_back(frag_in_set(frag_split(random_frame(50, 60), 1'b0, 0, 4), set));
    for (int index = 1; index < 4; index++) old_series.push_back(frag_new_in_set(flows, set));
    frag_probe(frag_bytes(old_series[0], 0), 0, EXC_NONE, 1'b0, "held first fragment");
    frag_probe(frag_bytes(old_series[0], 2), 0, EXC_NONE, 1'b1, "piece of the held first fragment");
    for (int index = 1; index < 4; index++) begin
      frag_probe(frag_bytes(old_series[index], 1), 0, EXC_NONE, 1'b1,
                 "piece of a series that expires");
    end
    frag_probe_check();
    start = cycle;
    while (cycle < frag_expired_from(start)) @(posedge clk);

    new_series.delete();
    new_series.push_back(frag_in_set(frag_split(random_frame(50, 60), 1'b0, 0, 4), set));
    for (int index = 1; index < 4; index++) new_series.push_back(frag_new_in_set(flows, set));
    frag_probe(frag_bytes(new_series[0], 0), 0, EXC_NONE, 1'b0,
               "first fragment beside a reserved way");
    frag_probe(frag_bytes(new_series[0], 2), 0, EXC_NONE, 1'b1, "piece of that first fragment");
    for (int index = 1; index < 3; index++) begin
      frag_probe(frag_bytes(new_series[index], 1), 0, EXC_NONE, 1'b1, "series in a freed way");
    end
    frag_probe(frag_bytes(new_series[3], 1), 0, EXC_FRAG_SET_FULL, 1'b0,
               "series beside a reserved way");
    frag_probe_check();
    wait_cycles(200);
    message = model.frag.unfreeze(cycle);
    check(message == "", message);
    u_res.set_hold(1'b0);
    frag_unclaim_all();
    drain();
  end
  frag_finish("frag_expired_ways");
  measure("frag_unswept_rounds", $sformatf("%0d of %0d", unswept_rounds, chains * rounds));
  measure("frag_old_pieces_open", $sformatf("%0d of %0d", open_pieces, old_pieces));
  check(model.frag.reserved_full == 2, $sformatf(
        "%0d FRAG_SET_FULL predicted beside a reserved entry, 2 rounds", model.frag.reserved_full));
  check(model.frag.timeouts_seen == chains * (4 + 3 * rounds) + 2 * 6, $sformatf(
        "%0d fragments timed out", model.frag.timeouts_seen));
endtask
