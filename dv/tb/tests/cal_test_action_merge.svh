// ACTION REGISTER WRITES UNDER TRAFFIC
localparam int unsigned ActionGroups = 12;
localparam int unsigned ActionFillerIndex = 100;
localparam logic [7:0] ActionFillerProtocol = 8'hFD;

typedef struct {
  longint accepted;
  logic [ACTION_WIDTH-1:0] action;
  logic [EXC_WIDTH-1:0] exception;
} action_seen_t;

string action_watch_flow;
bit action_watch_exceptions;
action_seen_t action_seen[$];

// Records every result of the watched flow, or every exception result, with its
// acceptance cycle. Results are sampled on the same edge as the scoreboard sees them.
task automatic action_watch();
  forever begin
    @(posedge clk);
    if (rst_n && res_valid && res_ready) begin
      cal_model_expect_t expected;
      expected = handle_expect[res_handle];
      if (action_watch_exceptions ? (expected.exception != EXC_NONE && !expected.frag_wait) :
          (action_watch_flow != "" && expected.flow == action_watch_flow)) begin
        action_seen.push_back('{
                              accepted: handle_cycle[res_handle],
                              action: res_action,
                              exception: res_exception
                              });
      end
    end
  end
endtask

// Twelve groups with one rule each that no frame of these tests matches, so every search
// probes every group. Frames use 10/8 and 192/8 addresses, ports from 1 up and protocols 6
// and 17, and every mask covers one of these fields.
task automatic action_setup();
  bit error;
  setup_engine();
  load_masks(ActionGroups);
  for (int group = 0; group < ActionGroups; group++) begin
    cal_key_t value;
    value = key_of(build(random_frame(0, 60)), 0);
    value.src_addr = {96'd0, 8'd11, 24'($urandom())};
    value.dst_addr = {96'd0, 8'd193, 24'($urandom())};
    value.src_port = '0;
    value.dst_port = '0;
    value.protocol = ActionFillerProtocol;
    rule_insert(ActionFillerIndex + group, group, $urandom_range(65535), 16'h5100 + group, value,
                error);
    check(!error, $sformatf("filler rule of group %0d refused", group));
  end
  action_watch_flow = "";
  action_watch_exceptions = 1'b0;
  fork
    action_watch();
  join_none
endtask

function automatic cal_frame_t action_cold_flow();
  cal_frame_t frame;
  cal_rule_ref_t rule;
  frame = random_frame(0, 60);
  rule  = model.search(key_of(build(frame), 0));
  check(rule.no_match, $sformatf("new flow matches rule %0d", rule.index));
  return frame;
endfunction

function automatic string action_flow_name(input cal_frame_t frame);
  return $sformatf("%h", key_of(build(frame), 0));
endfunction

// Values with the top bit set differ from every rule action of these tests.
function automatic logic [ACTION_WIDTH-1:0] action_new_value(input logic [ACTION_WIDTH-1:0] old);
  logic [ACTION_WIDTH-1:0] value;
  do value = 16'h8000 | 16'($urandom_range(16'h7FFF)); while (value == old);
  return value;
endfunction

// Counts the recorded results accepted after the write and checks that each carries the
// written value.
function automatic void action_check_after(input string name, input longint write_cycle,
                                           input logic [ACTION_WIDTH-1:0] value,
                                           output int after, output int before_new);
  int after_new;
  after = 0;
  after_new = 0;
  before_new = 0;
  foreach (action_seen[index]) begin
    if (action_seen[index].accepted > write_cycle) begin
      after++;
      if (action_seen[index].action == value) after_new++;
    end else if (action_seen[index].action == value) begin
      before_new++;
    end
  end
  check(after_new == after, $sformatf(
        "%s: %0d of %0d headers accepted after the write in cycle %0d carried 0x%04h",
        name,
        after_new,
        after,
        write_cycle,
        value
        ));
  check(after >= 20, $sformatf("%s: only %0d headers accepted after the write", name, after));
endfunction

// DEFAULT_ACTION written while a cold no-match flow is offered in every cycle, so the write
// lands on its miss, its merges and the hits that follow.
task automatic test_action_merge();
  int rounds;
  int after_total;
  logic [63:0] merges;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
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
    value = action_new_value(model.default_action);
    write_at = $urandom_range(60, 400);
    extra = $urandom_range(100, 600);
    name = $sformatf("round %0d", round);
    u_res.set_ready_percent(round % 3 == 2 ? 60 : 100);
    action_seen.delete();
    action_watch_flow = action_flow_name(flow);

    // One header of the flow per cycle, and the write completes write_at cycles in
    fork
      for (int packet = 0; packet < write_at + extra; packet++) send_frame(flow, 0, 0);
      begin
        wait_cycles(write_at - 2);
        reg_set(REG_DEFAULT_ACTION, {16'd0, value});
        write_cycle = default_write_cycle;
      end
    join
    drain();
    action_watch_flow = "";

    action_check_after(name, write_cycle, value, after, before_new);
    after_total += after;
    if (action_seen.size() != 0) begin
      measure($sformatf("action_merge_round%0d_write_offset", round), $sformatf(
              "%0d", write_cycle - action_seen[0].accepted));
    end
    measure($sformatf("action_merge_round%0d_after_write", round), $sformatf("%0d", after));
    measure($sformatf("action_merge_round%0d_in_flight_new", round), $sformatf("%0d", before_new
            ));
  end
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("action_merge", 1'b1);
  read_counter(COUNT_MERGE, merges);
  measure("action_merge_after_write", $sformatf("%0d", after_total));
  measure("action_merge_merges", $sformatf("%0d", merges));
  measure("action_merge_late_results", $sformatf("%0d", late_actions_seen));
endtask
