// RESET IN MID-TRAFFIC
localparam logic [APB_ADDR_WIDTH-1:0] ResetCheckAddrs[24] = '{
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_VXLAN_PORT,
    REG_PORT_CFG0,
    REG_PORT_CFG0 + 12'h4,
    REG_PORT_CFG0 + 12'h8,
    REG_PORT_CFG0 + 12'hC,
    REG_DEFAULT_ACTION,
    REG_EXCEPTION_ACTION,
    REG_FRAG_TIMEOUT,
    REG_FRAG_PRESCALE,
    REG_RSS_KEY0,
    REG_RSS_KEY0 + 12'h24,
    REG_RSS_TABLE0,
    REG_RSS_TABLE0 + 12'h7C,
    REG_CACHE_KEY0,
    REG_CACHE_KEY0 + 12'h28,
    REG_CACHE_KEY0 + 12'h2C,
    REG_RULE_VALUE0,
    REG_RULE_INFO,
    REG_RULE_PRIORITY,
    REG_RULE_ACTION,
    REG_RULE_CMD
};

task automatic traffic_burst(input cal_frame_t frames[$], input int count);
  for (int packet = 0; packet < count; packet++) begin
    send_frame(frames[$urandom_range(frames.size()-1)], $urandom_range(1), $urandom_range(1));
  end
endtask

// Asserts reset at a random point inside a clock cycle while headers and results move.
task automatic reset_in_traffic(input cal_frame_t frames[$], input int handle_base,
                                input bit hold_results);
  logic [31:0] value;
  bit          error;
  int          start_cycle;
  if (hold_results) u_res.set_hold(1'b1);
  fork
    traffic_burst(frames, 400);
  join_none
  wait_cycles(150 + $urandom_range(100));
  while (u_apb.busy) @(posedge clk);
  #($urandom_range(2 * ClockHalf - 1));
  rst_n = 1'b0;
  stall_cycles = 0;
  disable fork;
  u_hdr.flush();
  model.reset();
  reset_scoreboard(handle_base);
  u_res.set_hold(1'b0);
  wait_cycles(3);
  check(!hdr_ready && !res_valid && !pready, "port open during reset");
  @(negedge clk);
  rst_n = 1'b1;
  reset_end_cycle = cycle;

  // Header and register access in the first cycle after reset
  fork
    send_frame(frames[0], 0, 0);
  join_none
  start_cycle = cycle;
  u_apb.read(REG_ID, value, error);
  measure("first_access_cycles", $sformatf("%0d", cycle - start_cycle));
  check(value == CAL_ID_VALUE && !error, $sformatf("ID read 0x%08h after reset", value));
  reg_set(REG_DEFAULT_ACTION, 32'h0000_5A5A);
  reg_read(REG_DEFAULT_ACTION, value);


  // Rule command while the init sweep may still run
  stage_rule(1, NUM_GROUPS - 1, 1, 1, '0);
  rule_command(CMD_INSERT, 1'b1, error);
  reg_set(REG_DEFAULT_ACTION, 32'h0);
  foreach (ResetCheckAddrs[index]) reg_read(ResetCheckAddrs[index], value);
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    logic [63:0] count;
    reg_read(counter_addr(counter, 1'b1), value);
    check(value == 0, $sformatf("counter %0d latch reads 0x%08h after reset", counter, value));
    read_counter(counter, count);
    if (counter != COUNT_STALL)
      check(count == 0, $sformatf("counter %0d reads %0d after reset", counter, count));
  end
  check(model.outstanding == 0 && !hdr_ready, "header accepted before the engine was enabled");
endtask

task automatic test_reset();
  cal_frame_t frames[$];
  bit error;
  for (int index = 0; index < 128; index++) frames.push_back(random_frame(30, 50));
  setup_engine();
  load_masks(4);
  rules_from_frames(frames, 4, 64, 0);
  drain();

  // First reset with results flowing, second with the result port held
  for (int round = 0; round < 2; round++) begin
    reset_in_traffic(frames, 2048 * ((round + 1) % 2), round == 1);
    setup_engine();
    load_masks(4);
    rules_from_frames(frames, 4, 32, 100);
    drain();
    clear_counters();
    traffic_burst(frames, 500);
    drain();
    wait_empty();
    check_counters($sformatf("after_reset_%0d", round), 1'b1);
  end

  // Reset during a rule update
  stage_rule(2000, 1, 5, 5, key_of(build(frames[1]), 0));
  fork
    traffic_burst(frames, 200);
  join_none
  u_apb.write(REG_RULE_CMD, {30'd0, CMD_INSERT}, error);
  reset_in_traffic(frames, 1024, 1'b0);
  setup_engine();
  load_masks(4);
  rules_from_frames(frames, 4, 32, 0);
  drain();
  clear_counters();
  traffic_burst(frames, 300);
  drain();
  wait_empty();
  check_counters("after_update_reset", 1'b1);
endtask
