// APB ACCESS IN THE FIRST CYCLE AFTER RESET
typedef enum int {
  RESET_IDLE,
  RESET_TRAFFIC,
  RESET_RESULT_HELD,
  RESET_UPDATE
} reset_case_e;

typedef enum int {
  FIRST_CACHE_KEY,
  FIRST_PORT_CFG,
  FIRST_DEFAULT_ACTION,
  FIRST_RSS_KEY,
  FIRST_RULE_CMD,
  FIRST_STATUS_READ
} first_access_e;

longint first_access_delay[first_access_e];

// The access is posted while rst_n is low, so it is on the bus when the reset ends.
task automatic reset_first_access_round(input cal_frame_t frames[$], input reset_case_e reset_case,
                                        input first_access_e first, input int handle_base);
  logic [APB_ADDR_WIDTH-1:0] addr;
  logic [31:0] data;
  logic [31:0] value;
  bit          error;
  int          waits;
  longint      ticket;
  longint      edge_number;
  longint      rise_edge;
  bit          write;

  // Traffic, a held result port or an update in flight when reset falls
  if (reset_case == RESET_RESULT_HELD) u_res.set_hold(1'b1);
  if (reset_case == RESET_UPDATE) begin
    stage_rule(3000, 1, 7, 16'h3BB8, key_of(build(frames[2]), 0));
    u_apb.write(REG_RULE_CMD, {30'd0, CMD_INSERT}, error);
  end
  if (reset_case != RESET_IDLE) begin
    fork
      traffic_burst(frames, 400);
    join_none
    if (reset_case == RESET_UPDATE) wait_cycles(20 + $urandom_range(40));
    else wait_cycles(150 + $urandom_range(100));
  end
  while (u_apb.busy) @(posedge clk);
  #($urandom_range(2 * ClockHalf - 1));
  rst_n = 1'b0;
  stall_cycles = 0;
  disable fork;
  u_hdr.flush();
  model.reset();
  reset_scoreboard(handle_base);
  u_res.set_hold(1'b0);

  // The first access goes on the bus during reset
  write = 1'b1;
  data  = $urandom();
  case (first)
    FIRST_CACHE_KEY: addr = REG_CACHE_KEY0;
    FIRST_PORT_CFG: begin
      addr = REG_PORT_CFG0 + 12'h4;
      data = {19'd0, 5'b10111, 6'd0, PROFILE_L3};
    end
    FIRST_DEFAULT_ACTION: addr = REG_DEFAULT_ACTION;
    FIRST_RSS_KEY: addr = REG_RSS_KEY0 + 12'h10;
    FIRST_RULE_CMD: begin
      addr = REG_RULE_CMD;
      data = {30'd0, CMD_INSERT};
    end
    default: begin
      addr  = REG_STATUS;
      write = 1'b0;
    end
  endcase
  ticket = u_apb.post(write, addr, data, write ? 4'b1111 : 4'b0000);
  wait_cycles(3);
  check(!hdr_ready && !res_valid && !pready, "port open during reset");
  @(negedge clk);
  rst_n = 1'b1;
  reset_end_cycle = cycle;
  rise_edge = u_apb.edges;
  u_apb.collect(ticket, value, error, waits, edge_number);

  // Same delay from the rising edge for every reset
  if (!first_access_delay.exists(first)) first_access_delay[first] = edge_number - rise_edge;
  check(edge_number - rise_edge == first_access_delay[first], $sformatf(
        "%s after %s completed %0d edges after rst_n rose, earlier %0d", first.name(),
        reset_case.name(), edge_number - rise_edge, first_access_delay[first]));
  measure($sformatf("first_access_edges_%s_%s", reset_case.name(), first.name()), $sformatf(
          "%0d", edge_number - rise_edge));
  if (first == FIRST_RULE_CMD) begin
    check(error, "rule command accepted in the first cycle after reset");
    reg_read(REG_RULE_STATUS, value);
    check(value[3:0] == STATUS_BUSY, $sformatf("RULE_STATUS %0d after the first command",
                                               value[3:0]));
  end else if (write) begin
    check(!error, $sformatf("write 0x%03h refused in the first cycle after reset", addr));
    reg_read(addr, value);
    check(value == model_read_value(addr), $sformatf("0x%03h reads 0x%08h after its first write",
                                                     addr, value));
  end else begin
    check(!error && value[2] && value[4] && !value[3], $sformatf("STATUS 0x%08h after reset",
                                                                  value));
  end
  check(model.outstanding == 0 && !hdr_ready, "header accepted before the engine was enabled");

  // Traffic under the written configuration
  setup_engine();
  if (first == FIRST_PORT_CFG) set_port(1, PROFILE_L3, 5'b10111);
  load_masks(4);
  rules_from_frames(frames, 4, 32, 200);
  drain();
  clear_counters();
  for (int packet = 0; packet < 300; packet++) begin
    send_frame(frames[$urandom_range(frames.size()-1)], $urandom_range(3), $urandom_range(1));
  end
  drain();
  wait_empty();
  check_counters($sformatf("after_%s_%s", reset_case.name(), first.name()), 1'b1);
endtask

function automatic logic [31:0] model_read_value(input logic [APB_ADDR_WIDTH-1:0] addr);
  logic [31:0] value;
  logic [31:0] mask;
  bit error;
  model.read_expect(addr, value, mask, error);
  return value & mask;
endfunction

task automatic test_reset_access();
  cal_frame_t frames[$];
  int round;
  for (int index = 0; index < 128; index++) frames.push_back(random_frame(30, 50));
  setup_engine();
  load_masks(4);
  rules_from_frames(frames, 4, 32, 0);
  drain();

  // Twelve rounds pair every first access with two kinds of reset and every reset with three
  for (round = 0; round < 12; round++) begin
    reset_first_access_round(frames, reset_case_e'(round % 4), first_access_e'(round % 6),
                             (round % 4) * 1024);
  end
  measure("reset_rounds", $sformatf("%0d", round));
endtask
