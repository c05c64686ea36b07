// EXCEPTION_ACTION UNDER TRAFFIC
int action_broken_seen[cal_exc_e];

// Breaks a frame of the flow in one of four ways, each with a parser code.
task automatic action_send_broken(input cal_frame_t frame);
  cal_bytes_t bytes;
  cal_parse_t parse;
  int frame_len;
  int l3;
  bit mac_error;
  bytes = build(frame);
  l3 = outer_l3_offset(frame);
  frame_len = bytes.size();
  mac_error = 1'b0;
  case ($urandom_range(3))
    0: mac_error = 1'b1;
    1: frame_len = 10;
    2: frame_len = l3 + 10;
    default: bytes[l3] = 8'h55;  // version 5
  endcase
  parse = model.parse(window(bytes), frame_len, mac_error, PORT_WIDTH'(0));
  check(parse.exception != EXC_NONE, "broken frame without a parser code in the model");
  action_broken_seen[parse.exception]++;
  send(bytes, 0, 0, frame_len, mac_error);
endtask

// EXCEPTION_ACTION written while broken frames are mixed into a cached flow at one header
// per cycle.
task automatic test_action_exception();
  int rounds;
  int after_total;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  action_setup();
  drain();
  clear_counters();
  after_total = 0;

  for (int round = 0; round < rounds; round++) begin
    cal_frame_t flow;
    logic [ACTION_WIDTH-1:0] value;
    int write_at;
    int extra;
    int after;
    int before_new;
    longint write_cycle;
    string name;

    flow = action_cold_flow();
    repeat (2) send_frame(flow, 0, 0);
    drain();

    value = action_new_value(model.exception_action);
    write_at = $urandom_range(60, 400);
    extra = $urandom_range(100, 600);
    name = $sformatf("round %0d", round);
    u_res.set_ready_percent(round % 2 == 1 ? 70 : 100);
    action_seen.delete();
    action_watch_exceptions = 1'b1;

    fork
      for (int packet = 0; packet < write_at + extra; packet++) begin
        if ($urandom_range(2) == 0) action_send_broken(flow);
        else send_frame(flow, 0, 0);
      end
      begin
        wait_cycles(write_at - 2);
        reg_set(REG_EXCEPTION_ACTION, {16'd0, value});
        write_cycle = exception_write_cycle;
      end
    join
    drain();
    action_watch_exceptions = 1'b0;

    action_check_after(name, write_cycle, value, after, before_new);
    after_total += after;
    measure($sformatf("action_exception_round%0d_after_write", round), $sformatf("%0d", after));
    measure($sformatf("action_exception_round%0d_in_flight_new", round), $sformatf(
            "%0d", before_new));
  end
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("action_exception", 1'b1);
  foreach (action_broken_seen[code]) begin
    measure($sformatf("action_exception_%s", code.name()), $sformatf(
            "%0d", action_broken_seen[code]));
  end
  measure("action_exception_after_write", $sformatf("%0d", after_total));
  measure("action_exception_late_results", $sformatf("%0d", late_actions_seen));
endtask
