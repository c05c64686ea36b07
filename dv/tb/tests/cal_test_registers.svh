// REGISTER MAP AND RULE COMMAND STATUS
localparam logic [APB_ADDR_WIDTH-1:0] UnmappedAddrs[22] = '{
    12'h034,
    12'h038,
    12'h03C,
    12'h068,
    12'h07C,
    12'h130,
    12'h1FC,
    12'h22C,
    12'h248,
    12'h24C,
    12'h3FC,
    12'h460,
    12'h7FC,
    12'hFFC,
    12'h001,
    12'h002,
    12'h007,
    12'h0C3,
    12'h101,
    12'h20A,
    12'h23E,
    12'h402
};
localparam logic [3:0] PartialStrobes[7] = '{
    4'b0000,
    4'b0001,
    4'b0011,
    4'b0111,
    4'b1110,
    4'b1000,
    4'b0100
};

logic [APB_ADDR_WIDTH-1:0] register_words[$];  // read-write words without side effects
cal_frame_t register_flows[$];

function automatic void fill_register_words();
  register_words.delete();
  register_words.push_back(REG_VXLAN_PORT);
  for (int port = 0; port < NUM_PORTS; port++) register_words.push_back(REG_PORT_CFG0 + 12'(4 * port));
  register_words.push_back(REG_DEFAULT_ACTION);
  register_words.push_back(REG_EXCEPTION_ACTION);
  register_words.push_back(REG_FRAG_TIMEOUT);
  register_words.push_back(REG_FRAG_PRESCALE);
  for (int word = 0; word < RSS_KEY_WORDS; word++)
    register_words.push_back(REG_RSS_KEY0 + 12'(4 * word));
  for (int word = 0; word < RSS_TABLE_WORDS; word++)
    register_words.push_back(REG_RSS_TABLE0 + 12'(4 * word));
  for (int word = 0; word < CACHE_KEY_WORDS; word++)
    register_words.push_back(REG_CACHE_KEY0 + 12'(4 * word));
  for (int word = 0; word < RULE_VALUE_WORDS; word++)
    register_words.push_back(REG_RULE_VALUE0 + 12'(4 * word));
  register_words.push_back(REG_RULE_INFO);
  register_words.push_back(REG_RULE_PRIORITY);
  register_words.push_back(REG_RULE_ACTION);
endfunction

// Every read below is also compared with the model by the monitor.
task automatic read_all_words();
  logic [31:0] value;
  bit error;
  u_apb.read(REG_ID, value, error);
  u_apb.read(REG_CTRL, value, error);
  u_apb.read(REG_STATUS, value, error);
  u_apb.read(REG_RSS_CTRL, value, error);
  u_apb.read(REG_RULE_CMD, value, error);
  u_apb.read(REG_RULE_STATUS, value, error);
  foreach (register_words[index]) u_apb.read(register_words[index], value, error);
endtask

task automatic command_status(input logic [31:0] data, input cal_status_e expected,
                              input string what);
  bit error;
  logic [31:0] status;
  reg_write(REG_RULE_CMD, data, error);
  reg_read(REG_RULE_STATUS, status);
  check(error == (expected != STATUS_OK) && status[3:0] == expected, $sformatf(
        "%s: pslverr %0d RULE_STATUS %0d, expected %s", what, error, status[3:0], expected.name()));
  if (!error && data[1:0] != CMD_MASK) wait_update();
endtask

task automatic counter_preload(input int counter, input logic [63:0] value);
  reg_set(counter_addr(counter, 1'b1), value[63:32]);
  reg_set(counter_addr(counter, 1'b0), value[31:0]);
endtask

// Every flow a few times, each result checked by the monitor.
task automatic register_traffic();
  for (int round = 0; round < 3; round++) begin
    foreach (register_flows[index]) send_frame(register_flows[index], 0, 0);
  end
  drain();
endtask

task automatic test_register_map();
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] update_cycles_before;
  bit          error;
  cal_key_t    keys        [5];
  cal_key_t    masked_twin;
  int          busy_seen;
  int          refused_before;
  fill_register_words();

  // Reset values, read before the init sweep ends
  read_all_words();
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    u_apb.read(counter_addr(counter, 1'b0), value, error);
    u_apb.read(counter_addr(counter, 1'b1), value, error);
  end
  reg_read(REG_STATUS, status);
  check(status[4:1] == 4'b1010, $sformatf("STATUS 0x%08h after reset", status));
  reg_read(REG_RULE_STATUS, value);
  check(value == 0, $sformatf("RULE_STATUS 0x%08h after reset", value));
  reg_read(REG_UPDATE_CYCLES, value);
  check(value == 0, $sformatf("UPDATE_CYCLES 0x%08h after reset", value));

  // Unmapped and unaligned addresses
  foreach (UnmappedAddrs[index]) begin
    u_apb.read(UnmappedAddrs[index], value, error);
    check(error && value == 0, $sformatf(
          "read 0x%03h: 0x%08h pslverr %0d", UnmappedAddrs[index], value, error));
    u_apb.write(UnmappedAddrs[index], 32'hFFFF_FFFF, error);
    check(error, $sformatf("write 0x%03h accepted", UnmappedAddrs[index]));
  end
  read_all_words();

  // Reserved bits read zero, with all ones, random data and zeros written
  for (int pass = 0; pass < 4; pass++) begin
    foreach (register_words[index]) begin
      logic [31:0] data;
      data = $urandom();
      if (pass == 0) data = 32'hFFFF_FFFF;
      if (pass == 2) data = 32'h0;
      reg_write(register_words[index], data, error);
      check(!error, $sformatf("write 0x%03h refused while disabled and empty",
                              register_words[index]));
    end
    read_all_words();
  end

  // Partial strobes and writes to read-only registers change nothing
  foreach (register_words[index]) begin
    u_apb.write_strobe(register_words[index], $urandom(), PartialStrobes[index%7], error);
    check(error, $sformatf("write 0x%03h with pstrb %b accepted", register_words[index],
                           PartialStrobes[index%7]));
  end
  u_apb.write_strobe(REG_CTRL, 32'h3, 4'b0001, error);
  u_apb.write_strobe(REG_RSS_CTRL, 32'h1, 4'b0111, error);
  u_apb.write_strobe(REG_RULE_CMD, {30'd0, CMD_NONE}, 4'b1110, error);
  read_all_words();
  reg_read(REG_UPDATE_CYCLES, update_cycles_before);
  foreach (PartialStrobes[index]) begin
    logic [APB_ADDR_WIDTH-1:0] addr;
    case (index % 4)
      0: addr = REG_ID;
      1: addr = REG_STATUS;
      2: addr = REG_RULE_STATUS;
      default: addr = REG_UPDATE_CYCLES;
    endcase
    u_apb.write(addr, 32'hFFFF_FFFF, error);
    check(error, $sformatf("write to read-only 0x%03h accepted", addr));
  end
  reg_read(REG_UPDATE_CYCLES, value);
  check(value == update_cycles_before, $sformatf(
        "UPDATE_CYCLES 0x%08h after a write, was 0x%08h", value, update_cycles_before));
  reg_read(REG_RULE_STATUS, value);
  check(value == 0, $sformatf("RULE_STATUS 0x%08h after refused writes", value));
  read_all_words();

  // Commit only with bit 0, the shadow copy differs from the active one
  reg_set(REG_RSS_CTRL, 32'hFFFF_FFFE);
  read_all_words();
  reg_set(REG_RSS_CTRL, 32'hFFFF_FFFF);
  read_all_words();
  reg_read(REG_STATUS, status);
  check(status[3], $sformatf("STATUS 0x%08h after one commit", status));
  reg_set(REG_RSS_CTRL, 32'h1);
  read_all_words();
  reg_read(REG_STATUS, status);
  check(!status[3], $sformatf("STATUS 0x%08h after two commits", status));

  // CTRL keeps only the enable bit
  reg_set(REG_CTRL, 32'hFFFF_FFFE);
  reg_read(REG_CTRL, value);
  check(value == 0, $sformatf("CTRL 0x%08h after writing 0xFFFFFFFE", value));

  // Engine set up for the commands, with the RSS copy written above
  wait_init();
  reg_read(REG_STATUS, status);
  check(status[0] && status[4:1] == 4'b1010, $sformatf("STATUS 0x%08h after the sweep", status));
  reg_set(REG_DEFAULT_ACTION, {16'd0, DefaultActionValue});
  reg_set(REG_EXCEPTION_ACTION, {16'd0, ExceptionActionValue});
  reg_set(REG_VXLAN_PORT, 32'd4789);
  for (int port = 0; port < NUM_PORTS; port++) set_port(port, PROFILE_OUTER, RssAllFourTuple);
  reg_set(REG_CTRL, 32'hFFFF_FFFF);
  reg_read(REG_CTRL, value);
  check(value == 1, $sformatf("CTRL 0x%08h after writing 0xFFFFFFFF", value));
  for (int index = 0; index < 8; index++) register_flows.push_back(random_frame(30, 50));
  foreach (keys[index]) keys[index] = key_of(build(register_flows[index]), 0);
  group_mask(0, standard_mask(0));
  group_mask(1, standard_mask(0));
  register_traffic();

  // Statuses in the order of the command table
  command_status({30'd0, CMD_NONE}, STATUS_BAD_COMMAND, "command code 0");
  command_status(32'hFFFF_FFFC, STATUS_BAD_COMMAND, "command code 0 with upper bits set");
  reg_set(REG_RULE_INFO, 32'd5);
  command_status({30'd0, CMD_DELETE}, STATUS_INDEX_FREE, "delete of a free index");
  stage_rule(5, 0, 100, 16'h0505, keys[0]);
  command_status({30'd0, CMD_INSERT}, STATUS_OK, "insert of rule 5");
  stage_rule(5, 0, 200, 16'h0555, keys[1]);
  command_status({30'd0, CMD_INSERT}, STATUS_INDEX_USED, "insert to a used index");
  stage_rule(5, 0, 200, 16'h0555, keys[0]);
  command_status({30'd0, CMD_INSERT}, STATUS_INDEX_USED,
                 "insert to a used index with a duplicate value");
  masked_twin = keys[0];
  masked_twin.vni = 24'hABCDEF;
  stage_rule(6, 0, 300, 16'h0666, masked_twin);
  command_status({30'd0, CMD_INSERT}, STATUS_DUPLICATE, "duplicate outside the group mask");
  stage_rule(6, 1, 300, 16'h0666, keys[0]);
  command_status({30'd0, CMD_INSERT}, STATUS_OK, "same value in another group");
  stage_rule(0, 0, 0, 0, standard_mask(3));
  command_status(32'h8000_0003, STATUS_GROUP_BUSY, "mask write to a group that holds a rule");
  stage_rule(0, 2, 0, 0, standard_mask(2));
  command_status({30'd0, CMD_MASK}, STATUS_OK, "mask write to an empty group");
  register_traffic();

  // Commands while an insert is in flight get BUSY, and staging written after the update
  // point is kept for the next command
  stage_rule(7, 0, 400, 16'h0777, keys[2]);
  reg_write(REG_RULE_CMD, {30'd0, CMD_INSERT}, error);
  check(!error, "insert of rule 7 refused");
  stage_rule(8, 0, 500, 16'h0888, keys[3]);
  busy_seen = 0;
  for (int attempt = 0; attempt < 3; attempt++) begin
    logic [31:0] data;
    case (attempt)
      0: data = {30'd0, CMD_NONE};
      1: data = {30'd0, CMD_MASK};
      default: data = {30'd0, CMD_DELETE};
    endcase
    reg_read(REG_STATUS, status);
    reg_write(REG_RULE_CMD, data, error);
    reg_read(REG_RULE_STATUS, value);
    if (value[8]) begin
      check(error && value[3:0] == STATUS_BUSY && status[1], $sformatf(
            "command %0d during an update: pslverr %0d RULE_STATUS 0x%03h STATUS 0x%02h",
            data, error, value, status));
      busy_seen++;
    end
  end
  measure("register_busy_commands", $sformatf("%0d", busy_seen));
  check(busy_seen > 0, "no command was issued while the insert was in flight");
  wait_update();
  reg_read(REG_STATUS, status);
  check(!status[1], $sformatf("STATUS 0x%08h after the commit", status));
  command_status({30'd0, CMD_INSERT}, STATUS_OK, "insert staged after the earlier update point");
  register_traffic();

  // A group takes a new mask once its last rule is deleted, and the next insert uses it
  for (int index = 5; index <= 8; index += 1) begin
    if (index == 6) continue;
    reg_set(REG_RULE_INFO, 32'(index));
    command_status({30'd0, CMD_DELETE}, STATUS_OK, $sformatf("delete of rule %0d", index));
  end
  reg_set(REG_RULE_INFO, 32'd5);
  command_status({30'd0, CMD_DELETE}, STATUS_INDEX_FREE, "second delete of rule 5");
  stage_rule(0, 0, 0, 0, standard_mask(6));
  command_status({30'd0, CMD_MASK}, STATUS_OK, "mask write after the group emptied");
  stage_rule(5, 0, 50, 16'h0A05, keys[4]);
  command_status({30'd0, CMD_INSERT}, STATUS_OK, "insert under the new mask");
  begin
    cal_frame_t neighbour;
    neighbour = register_flows[4];
    neighbour.outer.dst_addr = ~neighbour.outer.dst_addr;
    neighbour.outer.dst_port = neighbour.outer.dst_port + 16'd1;
    register_flows.push_back(neighbour);
  end
  register_traffic();

  // A refused shadow write leaves RULE_STATUS
  stage_rule(9, 1, 300, 16'h0999, keys[0]);
  command_status({30'd0, CMD_INSERT}, STATUS_DUPLICATE, "duplicate in group 1");
  refused_before = rss_busy_seen;
  u_res.set_hold(1'b1);
  fork
    for (int packet = 0; packet < 60; packet++)
    send_frame(register_flows[packet%register_flows.size()], 0, 0);
  join_none
  wait_cycles(40);
  reg_set(REG_RSS_CTRL, 32'h1);
  for (int word = 0; word < RSS_TABLE_WORDS; word++)
    reg_set(REG_RSS_TABLE0 + 12'(4 * word), $urandom());
  reg_read(REG_RULE_STATUS, value);
  check(rss_busy_seen > refused_before, "no shadow write refused with headers held");
  check(value[3:0] == STATUS_DUPLICATE, $sformatf(
        "RULE_STATUS %0d after refused shadow writes, expected DUPLICATE", value[3:0]));
  u_res.set_hold(1'b0);
  wait fork;
  drain();

  // Counters wrap at 64 bits
  wait_empty();
  clear_counters();
  // HEADER and RESULT see 40 events, EXCEPTION 8 and HIT at least 4
  counter_preload(COUNT_HEADER, 64'hFFFF_FFFF_FFFF_FFF0);
  counter_preload(COUNT_RESULT, 64'hFFFF_FFFF_FFFF_FFF0);
  counter_preload(COUNT_EXCEPTION, 64'hFFFF_FFFF_FFFF_FFFC);
  counter_preload(COUNT_HIT, 64'hFFFF_FFFF_FFFF_FFFC);
  counter_preload(COUNT_MISS, 64'hFFFF_FFFF_FFFF_FFFF);
  counter_preload(COUNT_FILL, 64'hFFFF_FFFF_FFFF_FFFF);
  for (int packet = 0; packet < 40; packet++) begin
    send(build(register_flows[packet%register_flows.size()]), 0, 0, -1, packet % 5 == 0);
  end
  drain();
  wait_empty();
  check_counters("wrap", 1'b1);
  check(model.counts[COUNT_HEADER] < 64 && model.counts[COUNT_RESULT] < 64 &&
            model.counts[COUNT_EXCEPTION] < 64 && model.counts[COUNT_HIT] < 64,
        "counters did not wrap");
  read_all_words();
endtask

// ACCEPTANCE GATED BY CTRL.ENABLE
bit     gate_watch;
bit     gate_traffic_on;  // a member, because a forked process gets a copy of a local it only reads
bit     gate_traffic_running;
longint gate_ready_checks;
longint gate_same_cycle;

// Samples one picosecond after the falling edge, when every port of the cycle is stable.
task automatic gate_watcher();
  while (gate_watch) begin
    @(negedge clk);
    #1;
    if (rst_n && !model.enable) begin
      gate_ready_checks++;
      if (hdr_ready) fail("hdr_ready high in a cycle after CTRL.enable was cleared");
    end
    if (rst_n && psel && penable && pready && pwrite && paddr == REG_CTRL && !pwdata[0] &&
        hdr_valid && hdr_ready) begin
      gate_same_cycle++;
    end
  end
endtask

task automatic test_enable_gate();
  cal_frame_t flows[$];
  int         held_rounds;
  int         key_refused;
  bit         error;
  for (int index = 0; index < 48; index++) flows.push_back(random_frame(30, 50));
  setup_engine();
  load_masks(4);
  rules_from_frames(flows, 4, 32, 0);
  foreach (flows[index]) send_frame(flows[index], 0, 0);
  drain();
  clear_counters();
  gate_watch = 1'b1;
  gate_ready_checks = 0;
  gate_same_cycle = 0;
  held_rounds = 0;
  key_refused = 0;
  fork
    gate_watcher();
  join_none

  for (int round = 0; round < 16; round++) begin
    int waited;
    gate_traffic_on = 1'b1;
    gate_traffic_running = 1'b1;
    case (round % 4)
      0: u_res.set_ready_percent(100);
      1: u_res.set_ready_percent(70);
      2: u_res.set_ready_percent(100);
      default: u_res.set_ready_percent(40);
    endcase
    fork
      begin
        while (gate_traffic_on) begin
          int gap;
          gap = 0;
          if (round % 2 == 1) gap = $urandom_range(2);
          send_frame(flows[$urandom_range(flows.size()-1)], $urandom_range(NUM_PORTS - 1), gap);
        end
        gate_traffic_running = 1'b0;
      end
    join_none
    wait_cycles(50 + $urandom_range(60));

    // Disable under traffic, with the result port held in every fourth round. A cache key
    // write right after it must be refused while headers are still open.
    if (round % 4 == 2) u_res.set_hold(1'b1);
    reg_set(REG_CTRL, 32'h0);
    if (round % 4 == 3) begin
      reg_write(REG_CACHE_KEY0 + 12'(4 * $urandom_range(CACHE_KEY_WORDS - 1)), $urandom(), error);
      if (!error) check(model.outstanding == 0, "cache key write taken with headers open");
      else key_refused++;
    end
    wait_cycles(20 + $urandom_range(80));
    if (round % 4 == 2) begin
      if (res_valid) held_rounds++;
      u_res.set_hold(1'b0);
    end

    // Headers accepted before the write still complete
    waited = 0;
    while (model.outstanding != 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    check(model.outstanding == 0, $sformatf("%0d headers open while disabled", model.outstanding
          ));
    wait_empty();
    check(hdr_valid && !hdr_ready, "no header waiting while disabled");
    check_counters($sformatf("gate_round%0d", round), 1'b1);

    // Once empty, a new cache key is taken and every flow must miss again
    if (round % 4 == 3) begin
      for (int word = 0; word < CACHE_KEY_WORDS; word++) begin
        reg_write(REG_CACHE_KEY0 + 12'(4 * word), $urandom(), error);
        check(!error, $sformatf("cache key word %0d refused while disabled and empty", word));
      end
    end

    reg_set(REG_CTRL, 32'h1);
    wait_cycles(30 + $urandom_range(30));
    gate_traffic_on = 1'b0;
    while (gate_traffic_running) @(posedge clk);
    drain();
  end
  gate_watch = 1'b0;
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("enable_gate", 1'b1);
  measure("gate_ready_checks", $sformatf("%0d", gate_ready_checks));
  measure("gate_accept_in_write_cycle", $sformatf("%0d", gate_same_cycle));
  measure("gate_held_rounds", $sformatf("%0d", held_rounds));
  measure("gate_cache_key_refused", $sformatf("%0d", key_refused));
  check(key_refused > 0, "no cache key write was refused with headers open");
  check(gate_same_cycle > 0, "no header was accepted in the cycle of a CTRL.enable clear");
  check(held_rounds > 0, "no disable met a held result");
endtask

// RSS COMMITS AND PORT SETTINGS UNDER LINE-RATE TRAFFIC
longint commit_same_cycle;

task automatic commit_watcher();
  while (gate_watch) begin
    @(negedge clk);
    #1;
    if (rst_n && psel && penable && pready && pwrite && paddr == REG_RSS_CTRL && pwdata[0] &&
        hdr_valid && hdr_ready) begin
      commit_same_cycle++;
    end
  end
endtask

task automatic test_rss_commit_traffic();
  cal_frame_t  frames [$];
  logic [31:0] status;
  bit          error;
  bit          traffic_running;
  int          refused_before;
  int          commits;
  for (int index = 0; index < 64; index++) frames.push_back(profile_frame());
  setup_engine();
  load_masks(4);
  rules_from_frames(frames, 4, 48, 0);
  set_port(1, PROFILE_INNER, 5'b11111);
  set_port(2, PROFILE_L3, 5'b00011);
  set_port(3, PROFILE_OUTER, 5'b10101);
  drain();
  clear_counters();
  gate_watch = 1'b1;
  commit_same_cycle = 0;
  refused_before = rss_busy_seen;
  commits = 0;
  traffic_running = 1'b1;
  fork
    commit_watcher();
  join_none

  fork
    begin
      for (int packet = 0; packet < 12000; packet++) begin
        int gap;
        gap = 0;
        if (packet % 31 == 30 && packet % 2000 < 1000) gap = 9;
        send_frame(frames[$urandom_range(frames.size()-1)], $urandom_range(NUM_PORTS - 1), gap);
      end
      traffic_running = 1'b0;
    end
  join_none

  for (int round = 0; round < 40; round++) begin
    int polls;
    if (round % 3 == 2) u_res.set_ready_percent(85);
    else u_res.set_ready_percent(100);

    // The shadow copy is written once it is free, and every write must be taken
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
    end while (!status[2] && polls < 2000);
    check(status[2], "rss_shadow_free stayed low after a commit");
    for (int word = 0; word < RSS_KEY_WORDS; word++) begin
      reg_write(REG_RSS_KEY0 + 12'(4 * word), $urandom(), error);
      check(!error, $sformatf("RSS_KEY%0d refused with rss_shadow_free seen high", word));
    end
    for (int word = 0; word < RSS_TABLE_WORDS; word++) begin
      reg_write(REG_RSS_TABLE0 + 12'(4 * word), $urandom(), error);
      check(!error, $sformatf("RSS_TABLE%0d refused with rss_shadow_free seen high", word));
    end
    reg_read(REG_STATUS, status);
    check(status[2], $sformatf("STATUS 0x%08h, rss_shadow_free fell without a commit", status));

    // Port settings change between packets
    if (round % 4 == 1) begin
      set_port($urandom_range(NUM_PORTS - 1), cal_profile_e'($urandom_range(3)), 5'($urandom()));
    end
    if (round % 8 == 5) begin
      if ($urandom_range(1) != 0) reg_set(REG_VXLAN_PORT, 32'd4789);
      else reg_set(REG_VXLAN_PORT, 32'd8472);
    end

    // Commit, then write the copy that headers in flight still read
    wait_cycles($urandom_range(20));
    if (round % 2 == 0) reg_set(REG_RSS_CTRL, 32'h1);
    else reg_set(REG_RSS_CTRL, 32'hFFFF_FFFF);
    commits++;
    reg_write(REG_RSS_TABLE0 + 12'(4 * $urandom_range(RSS_TABLE_WORDS - 1)), $urandom(), error);
    reg_write(REG_RSS_KEY0 + 12'(4 * $urandom_range(RSS_KEY_WORDS - 1)), $urandom(), error);
    if (round % 5 == 0) reg_set(REG_RSS_CTRL, 32'h0);
  end
  while (traffic_running) @(posedge clk);
  drain();
  gate_watch = 1'b0;
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("rss_commit_traffic", 1'b1);
  measure("rss_commits", $sformatf("%0d", commits));
  measure("rss_commit_accept_same_cycle", $sformatf("%0d", commit_same_cycle));
  measure("rss_shadow_writes_refused", $sformatf("%0d", rss_busy_seen - refused_before));
  check(commit_same_cycle > 0, "no commit completed in a cycle with an acceptance");
  check(rss_busy_seen > refused_before, "no shadow write right after a commit was refused");
endtask
