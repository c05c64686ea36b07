// DELETE UNDER TRAFFIC
localparam int unsigned ActionDeleteIndex = 200;
localparam logic [15:0] ActionDeleteBase = 16'h6000;

// A flow hits on its own rule, the rule is deleted while the flow takes two of every three
// cycles, and DEFAULT_ACTION is written shortly after the update point.
task automatic test_action_delete();
  int rounds;
  int in_update_total;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  action_setup();
  drain();
  in_update_total = 0;

  for (int round = 0; round < rounds; round++) begin
    cal_frame_t flow;
    logic [ACTION_WIDTH-1:0] rule_action;
    logic [ACTION_WIDTH-1:0] old_value;
    logic [ACTION_WIDTH-1:0] value;
    logic [31:0] status;
    logic [31:0] cycles;
    int index;
    bit error;
    bit traffic_on;
    longint point;
    longint write_cycle;
    longint commit_cycle;
    int before_rule;
    int before_rule_ok;
    int between;
    int between_ok;
    int between_new;
    int after;
    int before_new;
    int after_in_update;
    string name;

    // Rule on the flow, and the flow cached with it
    flow = action_cold_flow();
    index = ActionDeleteIndex + round;
    rule_action = ActionDeleteBase + 16'(round);
    rule_insert(index, 0, $urandom_range(65535), rule_action, key_of(build(flow), 0), error);
    check(!error, $sformatf("rule %0d refused", index));
    repeat (4) send_frame(flow, 0, 0);
    drain();

    old_value = model.default_action;
    value = action_new_value(old_value);
    name = $sformatf("round %0d", round);
    u_res.set_ready_percent(round % 2 == 1 ? 70 : 100);
    action_seen.delete();
    action_watch_flow = action_flow_name(flow);
    traffic_on = 1'b1;
    point = -1;
    commit_cycle = -1;

    fork
      begin
        int packet;
        packet = 0;
        while (traffic_on) begin
          send_frame(flow, 0, packet % 2 == 0 ? 1 : 0);
          packet++;
        end
      end
      begin
        wait_cycles($urandom_range(20, 60));
        reg_set(REG_RULE_INFO, {20'd0, 12'(index)});
        reg_write(REG_RULE_CMD, {30'd0, CMD_DELETE}, error);
        check(!error, $sformatf("%s: delete of rule %0d refused", name, index));
        point = update_point;
        wait_cycles($urandom_range(0, 98));
        reg_set(REG_DEFAULT_ACTION, {16'd0, value});
        write_cycle = default_write_cycle;
        reg_read(REG_RULE_STATUS, status);
        check(model.check_rule_status(status) == "", model.check_rule_status(status));
        wait_update();
        reg_read(REG_UPDATE_CYCLES, cycles);
        commit_cycle = point + longint'(cycles);
        wait_cycles(200);
        traffic_on = 1'b0;
      end
    join
    drain();
    action_watch_flow = "";

    // Up to U the rule, then the old or the new default, and after the write the new one
    before_rule = 0;
    before_rule_ok = 0;
    between = 0;
    between_ok = 0;
    between_new = 0;
    after_in_update = 0;
    foreach (action_seen[position]) begin
      if (action_seen[position].accepted <= point) begin
        before_rule++;
        if (action_seen[position].action == rule_action) before_rule_ok++;
      end else if (action_seen[position].accepted <= write_cycle) begin
        between++;
        if (action_seen[position].action == old_value || action_seen[position].action == value)
          between_ok++;
        if (action_seen[position].action == value) between_new++;
      end else if (action_seen[position].accepted < commit_cycle) begin
        after_in_update++;
      end
    end
    check(before_rule_ok == before_rule, $sformatf(
          "%s: %0d of %0d headers accepted up to U carried the rule action 0x%04h",
          name,
          before_rule_ok,
          before_rule,
          rule_action
          ));
    check(between_ok == between, $sformatf(
          "%s: %0d of %0d headers accepted between U and the write carried a default action",
          name,
          between_ok,
          between
          ));
    action_check_after(name, write_cycle, value, after, before_new);
    in_update_total += after_in_update;
    measure($sformatf("action_delete_round%0d_write_after_update_point", round), $sformatf(
            "%0d", write_cycle - point));
    measure($sformatf("action_delete_round%0d_update_cycles", round), $sformatf("%0d", cycles));
    measure($sformatf("action_delete_round%0d_before_update_point", round), $sformatf(
            "%0d", before_rule));
    measure($sformatf("action_delete_round%0d_between", round), $sformatf(
            "%0d (%0d new)", between, between_new));
    measure($sformatf("action_delete_round%0d_after_write", round), $sformatf(
            "%0d (%0d before commit)", after, after_in_update));
  end
  u_res.set_ready_percent(100);
  wait_empty();
  measure("action_delete_after_write_in_update", $sformatf("%0d", in_update_total));
  check(in_update_total > 0, "no header was accepted between a write and the commit of its delete");
endtask
