// RANGE AND FIRST FRAGMENT RULES
// Headers whose outcome the case needs, checked against the model's prediction at acceptance
int       frag_probe_handle[$];
cal_exc_e frag_probe_code  [$];
bit       frag_probe_wait  [$];
string    frag_probe_name  [$];

// Sends one header and records the outcome the case needs: a code, or with wait set a fragment
// that takes its series result.
task automatic frag_probe(input cal_bytes_t bytes, input int gap, input cal_exc_e code,
                          input bit wait_series, input string name, input int frame_len = -1);
  while (free_handles.size() == 0 || u_hdr.items.size() > 8) @(posedge clk);
  frag_probe_handle.push_back(free_handles[0]);
  frag_probe_code.push_back(code);
  frag_probe_wait.push_back(wait_series);
  frag_probe_name.push_back(name);
  send(bytes, 0, gap, frame_len);
endtask

task automatic frag_probe_check();
  longint accepted;
  frag_accepted(accepted);
  foreach (frag_probe_handle[index]) begin
    cal_model_expect_t expected;
    expected = handle_expect[frag_probe_handle[index]];
    check(expected.exception == frag_probe_code[index] &&
              expected.frag_wait == frag_probe_wait[index], $sformatf(
          "%s: model predicts exception %0d wait %0d, the case needs %0d wait %0d",
          frag_probe_name[index], expected.exception, expected.frag_wait,
          frag_probe_code[index], frag_probe_wait[index]));
  end
  frag_probe_handle.delete();
  frag_probe_code.delete();
  frag_probe_wait.delete();
  frag_probe_name.delete();
endtask

function automatic cal_bytes_t frag_cut(input frag_datagram_t datagram, input int offset,
                                        input int payload, input bit more);
  return frag_piece(datagram.frame, 1'b0, offset, payload, more);
endfunction

// Frame length that cuts the TCP or UDP ports of a first fragment.
function automatic int frag_truncated_len(input frag_datagram_t datagram);
  return fragment_l3_start(datagram.frame, 1'b0) +
      ip_header_len(fragment_frame(datagram.frame, 1'b0, 0, 0, 1'b1).outer) + 2;
endfunction

task automatic frag_rules_round_end();
  longint start;
  frag_probe_check();
  frag_accepted(start);
  frag_unclaim_all();
  drain();
  while (cycle < start + frag_lifetime()) @(posedge clk);
endtask

task automatic test_frag_rules();
  cal_frame_t     flows[$];
  frag_datagram_t datagram;
  logic    [31:0] value;
  int             reads;
  longint         start;
  frag_setup(15, 200);
  for (int index = 0; index < 16; index++) flows.push_back(random_frame(30, 60));
  frag_rules(flows, 32);
  clear_counters();

  for (int round = 0; round < 2; round++) begin
    u_res.set_ready_percent(round == 0 ? 100 : 50);

    // A second first fragment, empty after a full one and full after an empty one
    datagram = frag_split(flows[0+8*round], 1'b0, 0, 4);
    frag_probe(frag_bytes(datagram, 0), 0, EXC_NONE, 1'b0, "first fragment");
    frag_probe(frag_cut(datagram, 0, 0, 1'b1), 0, EXC_FRAG_OVERLAP, 1'b0, "empty second first");
    for (int piece = 1; piece < 4; piece++) frag_send(datagram, piece, 1);
    frag_rules_round_end();

    datagram = frag_split(flows[1+8*round], 1'b0, 0, 4);
    frag_send(datagram, 2, 0);
    frag_probe(frag_cut(datagram, 0, 0, 1'b1), 0, EXC_NONE, 1'b0, "empty first");
    frag_probe(frag_bytes(datagram, 0), 0, EXC_FRAG_OVERLAP, 1'b0, "full second first");
    frag_probe(frag_cut(datagram, 0, 0, 1'b1), 3, EXC_FRAG_OVERLAP, 1'b0, "empty first again");
    frag_send(datagram, 1, 0);
    frag_send(datagram, 3, 0);
    frag_rules_round_end();

    // A coded first fragment after a clean one is refused and keeps its code
    datagram = frag_split(flows[2+8*round], 1'b0, 0, 4);
    frag_send(datagram, 1, 0);
    frag_probe(frag_bytes(datagram, 0), 0, EXC_NONE, 1'b0, "clean first");
    frag_probe(frag_cut(datagram, 0, 0, 1'b1), 2, EXC_TRUNCATED, 1'b0, "coded empty second first",
               frag_truncated_len(datagram));
    for (int piece = 2; piece < 4; piece++) frag_send(datagram, piece, 1);
    frag_rules_round_end();

    // A coded first fragment sets the series result, a clean one after it is refused
    datagram = frag_split(flows[3+8*round], 1'b0, 0, 4);
    frag_send(datagram, 2, 0);
    frag_probe(frag_bytes(datagram, 0), 0, EXC_TRUNCATED, 1'b0, "coded first",
               frag_truncated_len(datagram));
    frag_probe(frag_bytes(datagram, 0), 4, EXC_FRAG_OVERLAP, 1'b0, "clean second first");
    frag_send(datagram, 1, 0);
    frag_send(datagram, 3, 0);
    frag_rules_round_end();

    // A coded first fragment that overlaps a recorded piece records nothing
    datagram = frag_split(flows[4+8*round], 1'b0, 0, 4);
    frag_send(datagram, 1, 0);
    frag_probe(frag_cut(datagram, 0, datagram.payloads[0] + 8, 1'b1), 2, EXC_TRUNCATED, 1'b0,
               "coded overlapping first", frag_truncated_len(datagram));
    frag_probe(frag_bytes(datagram, 0), 2, EXC_NONE, 1'b0, "clean first after it");
    frag_send(datagram, 2, 0);
    frag_send(datagram, 3, 0);
    frag_rules_round_end();

    // Last fragments that end below a recorded range change nothing
    datagram = frag_split(flows[5+8*round], 1'b0, 0, 5);
    frag_send(datagram, 3, 0);
    frag_probe(frag_cut(datagram, datagram.offsets[1], 8, 1'b0), 1, EXC_FRAG_OVERLAP, 1'b0,
               "last fragment below a range");
    frag_probe(frag_cut(datagram, datagram.offsets[2], 0, 1'b0), 1, EXC_FRAG_OVERLAP, 1'b0,
               "empty last fragment below a range");
    frag_probe(frag_bytes(datagram, 4), 1, EXC_NONE, 1'b1, "real last fragment");
    for (int piece = 0; piece < 3; piece++) frag_send(datagram, piece, 1);
    frag_rules_round_end();

    // An empty range held alone is refused when repeated, and merges once it touches a range
    datagram = frag_split(flows[6+8*round], 1'b0, 0, 4);
    frag_probe(frag_cut(datagram, datagram.offsets[2], 0, 1'b1), 0, EXC_NONE, 1'b1, "empty piece");
    frag_probe(frag_cut(datagram, datagram.offsets[2], 0, 1'b1), 0, EXC_FRAG_OVERLAP, 1'b0,
               "empty piece again");
    frag_probe(frag_bytes(datagram, 2), 0, EXC_NONE, 1'b1, "piece after the empty one");
    frag_probe(frag_cut(datagram, datagram.offsets[2], 0, 1'b1), 0, EXC_NONE, 1'b1,
               "empty piece merged");
    frag_probe(frag_cut(datagram, datagram.offsets[1], 0, 1'b1), 2, EXC_NONE, 1'b1,
               "empty piece at a gap");
    frag_probe(frag_cut(datagram, datagram.offsets[1], 0, 1'b1), 0, EXC_FRAG_OVERLAP, 1'b0,
               "empty piece at a gap again");
    for (int piece = 0; piece < 4; piece++) begin
      if (piece != 2) frag_send(datagram, piece, 1);
    end
    frag_rules_round_end();
  end

  // Parked pieces of series without a first fragment leave by the sweep bound
  u_res.set_ready_percent(100);
  drain();
  model.frag.sweep_checked = 1'b1;
  for (int index = 0; index < 3; index++) begin
    datagram = frag_split(flows[8+index], 1'b0, 0, 4);
    frag_send(datagram, 1, 0);
    frag_send(datagram, 3, 0);
    wait_cycles(400 * index);
  end
  frag_unclaim_all();
  drain();
  model.frag.sweep_checked = 1'b0;

  // The FRAG_TIMEOUT counter counts at the transfer, read while timed-out pieces leave slowly
  u_res.set_ready_percent(30);
  for (int index = 0; index < 4; index++) begin
    datagram = frag_split(flows[12+index], 1'b0, 0, 6);
    for (int piece = 1; piece < 6; piece++) frag_send(datagram, piece, 0);
  end
  frag_accepted(start);
  frag_unclaim_all();
  while (cycle < start + 200 * 16) @(posedge clk);
  reads = 0;
  while (model.outstanding != 0) begin
    reg_read(counter_addr(COUNT_FRAG_TIMEOUT, 1'b0), value);
    reads++;
  end
  check(reads > 20, $sformatf("%0d counter reads while pieces timed out", reads));
  frag_finish("frag_rules");
  measure("frag_sweep_late_max", $sformatf("%0d", model.frag.timeout_late_max));
  check(model.frag.timeouts_seen == 26, $sformatf(
        "%0d fragments timed out, 26 parked without a first fragment", model.frag.timeouts_seen));
endtask
