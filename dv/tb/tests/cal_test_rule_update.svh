// RULE UPDATES
cal_frame_t update_frames[$];
int update_used[$];
int update_free[$];

// One random insert or delete; inserts follow traffic keys so that they change results.
task automatic random_update(input bit wait_commit);
  bit error;
  bit delete_rule;
  delete_rule = update_free.size() == 0;
  if (!delete_rule && update_used.size() > 64) delete_rule = $urandom_range(1) == 0;
  if (delete_rule) begin
    int position;
    position = $urandom_range(update_used.size() - 1);
    reg_set(REG_RULE_INFO, {20'd0, 12'(update_used[position])});
    rule_command(CMD_DELETE, wait_commit, error);
    check(!error, $sformatf("delete of rule %0d refused", update_used[position]));
    if (!error) begin
      update_free.push_back(update_used[position]);
      update_used.delete(position);
    end
  end else begin
    int position;
    int group;
    cal_key_t value;
    position = $urandom_range(update_free.size() - 1);
    group = $urandom_range(7);
    value = key_of(build(update_frames[$urandom_range(update_frames.size()-1)]), 0);
    stage_rule(update_free[position], group, $urandom_range(65535),
               16'h6000 + update_free[position], value);
    rule_command(CMD_INSERT, wait_commit, error);
    if (!error) begin
      update_used.push_back(update_free[position]);
      update_free.delete(position);
    end
  end
endtask

task automatic update_setup();
  setup_engine();
  load_masks(8);
  for (int index = 0; index < 256; index++) update_frames.push_back(random_frame(30, 50));
  for (int index = 0; index < 512; index++) update_free.push_back(index);
  for (int rule = 0; rule < 128; rule++) random_update(1'b1);
endtask

// Commands between bursts, with the engine drained around each command.
task automatic test_rule_update();
  int commands;
  if (!$value$plusargs("commands=%d", commands)) commands = 150;
  update_setup();
  drain();
  clear_counters();
  u_res.set_ready_percent(80);
  for (int command = 0; command < commands; command++) begin
    for (int packet = 0; packet < 100; packet++) begin
      send_frame(update_frames[$urandom_range(update_frames.size()-1)], 0, $urandom_range(1));
    end
    drain();
    random_update(1'b1);
  end
  drain();
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("rule_update", 1'b1);
  measure("update_cycles_max", $sformatf("%0d", update_cycles_max));
endtask

// Commands under continuous 64-byte traffic at line rate. Some updates run with the result
// port held, and some are followed at once by a second command that must see BUSY.
task automatic test_rule_update_hitless();
  int commands;
  int busy_before;
  bit traffic_on;
  if (!$value$plusargs("commands=%d", commands)) commands = 1000;
  update_setup();
  drain();
  traffic_on  = 1'b1;
  busy_before = 0;
  u_res.set_ready_percent(100);
  fork
    begin
      int packet;
      packet = 0;
      while (traffic_on) begin
        send_frame(update_frames[$urandom_range(update_frames.size()-1)], 0,
                   (packet % 31 == 30) ? 9 : 0);
        packet++;
      end
    end
    begin
      for (int command = 0; command < commands; command++) begin
        if (command % 10 == 3) begin
          bit error;
          logic [31:0] status;
          u_res.set_hold(1'b1);
          random_update(1'b0);
          reg_write(REG_RULE_CMD, {30'd0, CMD_NONE}, error);
          reg_read(REG_RULE_STATUS, status);
          if (status[8]) begin
            check(error && status[3:0] == STATUS_BUSY, $sformatf(
                  "second command during an update: pslverr %0d status %0d", error, status[3:0]));
            busy_before++;
          end
          wait_cycles(100);
          u_res.set_hold(1'b0);
          wait_update();
        end else begin
          random_update(1'b1);
        end
        if (command % 100 == 99) $display("hitless: %0d commands", command + 1);
      end
      traffic_on = 1'b0;
    end
  join
  drain();
  wait_empty();
  check_counters("rule_update_hitless", 1'b0);
  measure("update_cycles_max", $sformatf("%0d", update_cycles_max));
  measure("busy_commands", $sformatf("%0d", busy_before));
  check(busy_before > 0, "no command saw BUSY during an update");
  check(update_cycles_max <= 3000, $sformatf("update took %0d cycles, above 3000", update_cycles_max
        ));
endtask
