// COMMON SET-UP
localparam logic [15:0] DefaultActionValue = 16'hD0D0;
localparam logic [15:0] ExceptionActionValue = 16'hEEEE;
localparam logic [4:0] RssAllFourTuple = 5'b01111;

// Seed of the generators that tests own, from the command line alone.
function automatic longint unsigned test_seed();
  int unsigned seed;
  if ($value$plusargs("seed=%d", seed)) return longint'(seed);
  if ($value$plusargs("verilator+seed+%d", seed)) return longint'(seed);
  return 1;
endfunction

function automatic cal_frame_t random_frame(input int ipv6_percent, input int tcp_percent);

  /* verilator no_inline_task */
  cal_frame_t frame;
  frame = default_frame();
  frame.outer = random_level(ipv6_percent, tcp_percent);
  frame.frame_len = CAL_FRAME_MIN_LEN;
  return frame;
endfunction

task automatic set_port(input int port, input cal_profile_e profile, input logic [4:0] rss_set);
  reg_set(REG_PORT_CFG0 + 12'(4 * port), {19'd0, rss_set, 6'd0, profile});
endtask

// Loads a random RSS key and table into the shadow copy and commits it.
task automatic random_rss();
  for (int word = 0; word < RSS_KEY_WORDS; word++)
    reg_set(REG_RSS_KEY0 + 12'(4 * word), $urandom());
  for (int word = 0; word < RSS_TABLE_WORDS; word++)
    reg_set(REG_RSS_TABLE0 + 12'(4 * word), $urandom() & 32'h7F7F_7F7F);
  reg_set(REG_RSS_CTRL, 32'h1);
endtask

task automatic setup_engine();
  wait_init();
  reg_set(REG_DEFAULT_ACTION, {16'd0, DefaultActionValue});
  reg_set(REG_EXCEPTION_ACTION, {16'd0, ExceptionActionValue});
  for (int port = 0; port < NUM_PORTS; port++) set_port(port, PROFILE_OUTER, RssAllFourTuple);
  random_rss();
  start_engine();
endtask

// Rules taken from flow keys, spread over the given groups.
task automatic rules_from_frames(input cal_frame_t frames[$], input int groups, input int count,
                                 input int first_index);
  bit error;
  if ($test$plusargs("skip_rules")) return;
  for (int rule = 0; rule < count; rule++) begin
    cal_frame_t frame;
    frame = frames[$urandom_range(frames.size()-1)];
    insert_from_key(first_index + rule, rule % groups, key_of(build(frame), 0), error);
  end
endtask

// Draws frames whose key falls in the given cache set on port 0.
function automatic cal_frame_t frame_in_set(input int set, input int ipv6_percent);
  cal_frame_t frame;
  do begin
    frame = random_frame(ipv6_percent, 50);
  end while (model.cache_set(
      key_of(build(frame), 0)
  ) != set);
  return frame;
endfunction

task automatic send_frame(input cal_frame_t frame, input int port, input int gap);
  send(build(frame), port, gap);
endtask
