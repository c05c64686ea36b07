// COHERENCE AND UPDATE CORNER CASES
localparam int unsigned CohBaseIndex = 4000;
localparam int unsigned CohBackgroundIndex = 3000;
localparam logic [15:0] CohBaseAction = 16'h0B00;
localparam int unsigned CohTopPriority = 65535;
localparam int unsigned CohPoolFrames = 8192;

int coh_next_index;
cal_frame_t coh_pool[CACHE_SETS][$];
int coh_trials;
int coh_cases_hit;
int coh_held;  // headers of one flow whose chain the held port keeps from draining

// Ends the test when it runs past its cycle budget, whatever the progress.
task automatic coh_start(input longint limit);
  coh_trials = 0;
  coh_cases_hit = -1;
  if (!$value$plusargs("held=%d", coh_held)) coh_held = 8;
  fork
    begin
      wait_cycles(int'(limit));
      $fatal(1, "ERROR: %s ran past its limit of %0d cycles", test_name, limit);
    end
  join_none
endtask

// Masks, a low-priority rule that matches every TCP flow on port 0, and background rules
// that make searches probe most groups.
task automatic coh_setup(input int background);
  bit error;
  setup_engine();
  load_masks(NUM_GROUPS);
  coh_next_index = 0;
  rule_insert(CohBaseIndex, 5, 1, CohBaseAction, key_of(build(random_frame(0, 100)), 0), error);
  check(!error, "base rule refused");
  coh_background(background);
endtask

task automatic coh_background(input int count);
  cal_frame_t frames[$];
  for (int index = 0; index < count; index++) frames.push_back(random_frame(0, 100));
  rules_from_frames(frames, NUM_GROUPS, count, CohBackgroundIndex);
endtask

// Cold IPv4 TCP flows sorted by cache set.
function automatic void coh_fill_pool();
  for (int index = 0; index < CohPoolFrames; index++) begin
    cal_frame_t frame;
    frame = random_frame(0, 100);
    coh_pool[model.cache_set(key_of(build(frame), 0))].push_back(frame);
  end
endfunction

function automatic cal_frame_t coh_take(input int set);
  while (coh_pool[set].size() == 0) begin
    cal_frame_t frame;
    frame = random_frame(0, 100);
    coh_pool[model.cache_set(key_of(build(frame), 0))].push_back(frame);
  end
  return coh_pool[set].pop_front();
endfunction

// A cold flow in any set of the given parity other than the one to avoid.
function automatic cal_frame_t coh_take_parity(input int parity, input int avoid);
  int set;
  do set = $urandom_range(CACHE_SETS - 1); while (set % 2 != parity || set == avoid);
  return coh_take(set);
endfunction

function automatic cal_key_t coh_key(input cal_frame_t frame);
  return key_of(build(frame), 0);
endfunction

// Sends on port 0 and returns the handle taken from the pool.
task automatic coh_send(input cal_frame_t frame, input int gap, output int handle);
  while (free_handles.size() == 0 || u_hdr.items.size() > 8) @(posedge clk);
  handle = free_handles[0];
  send_frame(frame, 0, gap);
endtask


// Top-priority exact rule on one flow; returns its index.
task automatic coh_exact_rule(input cal_frame_t frame, input bit wait_commit, output int index);
  bit error;
  index = coh_next_index++;
  stage_rule(index, 0, CohTopPriority, 16'h7000 + index, coh_key(frame));
  rule_command(CMD_INSERT, wait_commit, error);
  check(!error, $sformatf("exact rule %0d refused", index));
endtask

task automatic coh_stage_exact(input cal_frame_t frame, output int index);
  index = coh_next_index++;
  stage_rule(index, 0, CohTopPriority, 16'h7000 + index, coh_key(frame));
endtask

// Issues the staged command without waiting for the commit; returns the update point.
task automatic coh_command(input cal_cmd_e command, output longint point);
  bit error;
  rule_command(command, 1'b0, error);
  check(!error, $sformatf("command %s refused", command.name()));
  point = update_point;
endtask

task automatic coh_delete(input int index, output longint point);
  reg_set(REG_RULE_INFO, {20'd0, 12'(index)});
  coh_command(CMD_DELETE, point);
endtask

// A command right after an accepted one must see BUSY, unless the first has already
// committed, which UPDATE_CYCLES tells.
task automatic coh_second_command(input cal_cmd_e command, input longint first_point,
                                  output bit accepted);
  bit error;
  logic [31:0] status;
  logic [31:0] cycles;
  rule_command(command, 1'b0, error);
  accepted = !error;
  if (!accepted) begin
    reg_read(REG_RULE_STATUS, status);
    if (status[8])
      check(status[3:0] == STATUS_BUSY, $sformatf(
            "command during an update refused with status %0d, not BUSY", status[3:0]));
  end else begin
    reg_read(REG_UPDATE_CYCLES, cycles);
    check(first_point + longint'(cycles) <= update_point, $sformatf(
          "command accepted in cycle %0d while the update of cycle %0d was in flight",
          update_point,
          first_point
          ));
  end
endtask

task automatic coh_read_searches(output logic [63:0] searches);
  read_counter(COUNT_SEARCH, searches);
endtask

function automatic void coh_report();
  measure("trials", $sformatf("%0d", coh_trials));
  if (coh_cases_hit >= 0) measure("cases_hit", $sformatf("%0d", coh_cases_hit));
endfunction

// CASE 1, INSERT BURST
// A top-priority rule for flow K lands while K is cached, then while K is missing. K is
// sent back to back across the update point and until commit. In the second part the
// start of the burst is swept against the command write so that the update point falls
// before the first miss, while it is searching, while its chain drains and after its fill.
task automatic test_coh_insert_burst_reown();
  coh_start(600000);
  coh_setup(64);
  for (int trial = 0; trial < 4; trial++) begin
    cal_frame_t flow;
    bit burst_on;
    int index;
    flow = random_frame(0, 100);
    send_frame(flow, 0, 0);
    drain();
    coh_stage_exact(flow, index);
    burst_on = 1'b1;
    fork
      while (burst_on) send_frame(flow, 0, 0);
      begin
        longint point;
        wait_cycles(20 + 7 * trial);
        coh_command(CMD_INSERT, point);
        wait_update();
        wait_cycles(40);
        burst_on = 1'b0;
      end
    join
    drain();
    coh_trials++;
  end
  for (int offset = -24; offset <= 72; offset += 4) begin
    cal_frame_t flow;
    bit burst_on;
    int index;
    flow = random_frame(0, 100);
    coh_stage_exact(flow, index);
    burst_on = 1'b1;
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        while (burst_on) send_frame(flow, 0, 0);
      end
      begin
        longint point;
        if (offset < 0) wait_cycles(-offset);
        coh_command(CMD_INSERT, point);
        wait_update();
        wait_cycles(40);
        burst_on = 1'b0;
      end
    join
    drain();
    coh_trials++;
  end
  coh_report();
endtask

// CASES 2 AND 3, DELETE TAKEOVER
// K's best rule stays in place while a lower rule is deleted. The results of the first eight
// K headers are held at the port until their search has long returned, the delete lands,
// three more K headers follow, and then the port opens. A trial in which the post-update
// headers took over the pending way shows a second search, which is counted.
task automatic test_coh_delete_takeover_order();
  coh_start(400000);
  coh_setup(32);
  coh_cases_hit = 0;
  for (int trial = 0; trial < 12; trial++) begin
    cal_frame_t flow;
    cal_frame_t other;
    int best;
    int lower;
    bit error;
    longint point;
    logic [63:0] searches_before;
    logic [63:0] searches_after;
    flow  = random_frame(0, 100);
    other = random_frame(0, 100);
    coh_exact_rule(flow, 1'b1, best);

    // The deleted rule matches K below its best rule, or matches another flow
    lower = coh_next_index++;
    rule_insert(lower, 14, 2, 16'h5000 + lower, coh_key(trial % 2 == 0 ? flow : other), error);
    check(!error, $sformatf("rule %0d refused", lower));

    // Enough headers that the result buffers cannot take the whole chain, which keeps the
    // way pending while the port is held
    coh_read_searches(searches_before);
    u_res.set_hold(1'b1);
    for (int packet = 0; packet < coh_held; packet++) send_frame(flow, 0, 0);
    wait_cycles(200 + 60 * (trial % 3));
    coh_delete(lower, point);
    wait_cycles(3 * (trial % 4));
    for (int packet = 0; packet < 3; packet++) send_frame(flow, 0, trial % 3);
    wait_cycles(150);
    u_res.set_hold(1'b0);
    wait_update();
    drain();
    coh_read_searches(searches_after);
    if (searches_after - searches_before >= 2) coh_cases_hit++;
    coh_trials++;
  end
  check(coh_cases_hit > 0, "no trial took over a pending pre-update way");
  coh_report();
endtask

// CASE 4, TAKEOVER IN THE FILL CYCLE
// As above with a rule of another flow deleted. The first entry's fill follows the
// release of the result port by a few cycles, so the three later K headers are accepted
// from 20 cycles before to 30 cycles after the release, one cycle apart per trial, and
// the re-own at D falls before, in and after the fill cycle.
task automatic test_coh_takeover_same_cycle();
  int first_delay;
  int last_delay;
  if (!$value$plusargs("first_delay=%d", first_delay)) first_delay = -20;
  if (!$value$plusargs("last_delay=%d", last_delay)) last_delay = 30;
  coh_start(800000);
  coh_setup(32);
  coh_cases_hit = 0;
  for (int delay = first_delay; delay <= last_delay; delay++) begin
    cal_frame_t flow;
    cal_frame_t other;
    int best;
    int victim;
    longint point;
    logic [63:0] searches_before;
    logic [63:0] searches_after;
    flow  = random_frame(0, 100);
    other = random_frame(0, 100);
    coh_exact_rule(flow, 1'b1, best);
    coh_exact_rule(other, 1'b1, victim);

    coh_read_searches(searches_before);
    u_res.set_hold(1'b1);
    for (int packet = 0; packet < coh_held; packet++) send_frame(flow, 0, 0);
    wait_cycles(150);
    coh_delete(victim, point);
    if (delay >= 0) begin
      u_res.set_hold(1'b0);
      for (int packet = 0; packet < 3; packet++) send_frame(flow, 0, packet == 0 ? delay : 0);
    end else begin
      for (int packet = 0; packet < 3; packet++) send_frame(flow, 0, 0);
      wait_cycles(-delay);
      u_res.set_hold(1'b0);
    end
    wait_update();
    drain();
    coh_read_searches(searches_after);
    if (searches_after - searches_before >= 2) coh_cases_hit++;
    coh_trials++;
  end
  coh_report();
endtask

// CASE 5, FILL BEFORE ITS INSTALL
// Hits to other sets of the same bank keep that bank busy in every cycle, so installs to
// the target set wait for their forced slot. Only the base rule is loaded, which keeps
// searches to one probe and brings the fill as close to the install as the engine allows.
// A fill written ahead of its install would leave the owner field in the result word, and
// the repeated headers of each flow would then hit on the wrong action.
task automatic test_coh_fill_before_install();
  cal_frame_t busy[2][$];
  coh_start(400000);
  coh_setup(0);
  coh_fill_pool();
  for (int parity = 0; parity < 2; parity++) begin
    for (int index = 0; index < 48; index++) busy[parity].push_back(coh_take_parity(parity, -1));
    foreach (busy[parity][index]) send_frame(busy[parity][index], 0, 0);
  end
  drain();
  wait_empty();
  clear_counters();
  for (int round = 0; round < 16; round++) begin
    int target;
    int parity;
    int spacing;
    cal_frame_t misses[$];
    target  = $urandom_range(CACHE_SETS - 1);
    parity  = target % 2;
    spacing = 1 + round % 6;
    for (int index = 0; index < 6; index++) misses.push_back(coh_take(target));
    for (int slot = 0; slot < 6 * spacing + 24; slot++) begin
      if (slot % spacing == 0 && slot / spacing < misses.size()) begin
        send_frame(misses[slot/spacing], 0, 0);
      end else begin
        send_frame(busy[parity][$urandom_range(busy[parity].size()-1)], 0, 0);
      end
    end
    for (int slot = 0; slot < 40; slot++) begin
      if (slot % 5 == 0) send_frame(misses[$urandom_range(misses.size()-1)], 0, 0);
      else send_frame(busy[parity][$urandom_range(busy[parity].size()-1)], 0, 0);
    end
    drain();
    coh_trials++;
  end
  wait_empty();
  check_counters("fill_before_install", 1'b1);
  coh_report();
endtask

// CASE 6, MISS TRACKER FULL
// Four misses take every way of one set and enough misses elsewhere fill the tracker.
// Further misses to that set then wait at D, for a free entry and for a pending victim,
// while fills land. A tracker that frees an entry only after the waiting header has passed
// D never moves again, which the watchdog reports. The second part does the same with one
// flow and an insert that matches it, swept against the start of the burst.
task automatic test_coh_tracker_full_wait();
  coh_start(800000);
  coh_setup(96);
  coh_fill_pool();
  clear_counters();
  for (int round = 0; round < 6; round++) begin
    int target;
    cal_frame_t same[$];
    target = $urandom_range(CACHE_SETS - 1);
    u_res.set_ready_percent(round % 2 == 0 ? 100 : 40);
    for (int index = 0; index < 7; index++) same.push_back(coh_take(target));
    for (int index = 0; index < 4; index++) send_frame(same[index], 0, 0);
    for (int index = 0; index < MISS_ENTRIES; index++) begin
      send_frame(coh_take($urandom_range(CACHE_SETS - 1)), 0, 0);
    end
    for (int index = 4; index < same.size(); index++) send_frame(same[index], 0, 0);
    for (int index = 0; index < same.size(); index++) send_frame(same[index], 0, 0);
    drain();
    coh_trials++;
  end
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("tracker_full", 1'b1);

  for (int offset = 0; offset <= 60; offset += 6) begin
    cal_frame_t flow;
    int index;
    flow = coh_take($urandom_range(CACHE_SETS - 1));
    coh_stage_exact(flow, index);
    fork
      begin
        for (int miss = 0; miss < MISS_ENTRIES; miss++) begin
          send_frame(coh_take($urandom_range(CACHE_SETS - 1)), 0, 0);
        end
        for (int packet = 0; packet < 24; packet++) send_frame(flow, 0, 0);
      end
      begin
        longint point;
        wait_cycles(offset);
        coh_command(CMD_INSERT, point);
        wait_update();
      end
    join
    for (int packet = 0; packet < 4; packet++) send_frame(flow, 0, 0);
    drain();
    coh_trials++;
  end
  coh_report();
endtask

// CASE 7 AND R1, COMMIT AFTER A PRE-UPDATE FILL
// K misses, eight of its headers are held at the port. A rule that changes K's best match is
// inserted, or K's best rule is deleted, and the port stays closed for 4,000 cycles, long
// enough for the scrub. After the port opens and the update commits, K must get the new
// best rule. A deleted index is then reused for another flow, so an old fill carrying that
// index would show as the other flow's action.
task automatic test_coh_commit_waits_prefill();
  int held_commits;
  coh_start(600000);
  coh_setup(32);
  held_commits = 0;
  for (int trial = 0; trial < 6; trial++) begin
    cal_frame_t flow;
    cal_frame_t other;
    int index;
    longint point;
    logic [31:0] status;
    bit error;
    flow  = random_frame(0, 100);
    other = random_frame(0, 100);
    if (trial % 2 == 1) coh_exact_rule(flow, 1'b1, index);

    u_res.set_hold(1'b1);
    for (int packet = 0; packet < coh_held; packet++) send_frame(flow, 0, 0);
    wait_cycles(100);
    if (trial % 2 == 0) begin
      coh_stage_exact(flow, index);
      coh_command(CMD_INSERT, point);
    end else begin
      coh_delete(index, point);
    end
    send_frame(flow, 0, 5);
    wait_cycles(4000);
    reg_read(REG_RULE_STATUS, status);
    if (status[8]) held_commits++;
    u_res.set_hold(1'b0);
    wait_update();
    for (int packet = 0; packet < 4; packet++) send_frame(flow, 0, packet);
    drain();

    // Reuse the deleted index for another flow
    if (trial % 2 == 1) begin
      rule_insert(index, 0, CohTopPriority, 16'h6800 + index, coh_key(other), error);
      check(!error, $sformatf("reuse of index %0d refused", index));
      for (int packet = 0; packet < 4; packet++) send_frame(flow, 0, packet);
      send_frame(other, 0, 0);
      drain();
    end
    coh_trials++;
  end
  measure("commit_held_by_prefill", $sformatf("%0d", held_commits));
  check(held_commits > 0,
        "no update was still in flight after 4000 cycles of a held pre-update chain");
  coh_report();
endtask

// CASE 8 AND R2, STORE WRITE AFTER PRE-UPDATE HEADERS
// Every flow of this test has destination port 80 and its best rule is one port rule.
// A cached flow's result is held at the port, which stops D, and fresh flows queue up
// behind it. The delete of the port rule is issued from 0 to 23 cycles after the first of
// them is offered, so that its update point falls on an accepted header and on headers
// held upstream of D. All of them must still get the port rule. Right after each commit
// the rule is inserted again, and a command issued at once after that one must see BUSY.
task automatic test_coh_write_waits_preheader();
  cal_frame_t warm;
  int port_rule;
  int accepted_at_point;
  bit error;
  coh_start(600000);
  setup_engine();
  load_masks(NUM_GROUPS);
  coh_next_index = 0;
  port_rule = 100;
  warm = coh_port80(random_frame(0, 100));
  stage_rule(port_rule, 3, 60000, 16'h3000, coh_key(warm));
  rule_command(CMD_INSERT, 1'b1, error);
  check(!error, "port rule refused");
  rule_insert(CohBaseIndex, 5, 1, CohBaseAction, coh_key(warm), error);
  check(!error, "base rule refused");
  coh_background(32);
  send_frame(warm, 0, 0);
  drain();
  accepted_at_point = 0;
  coh_cases_hit = 0;

  for (int offset = 0; offset < 24; offset++) begin
    cal_frame_t fresh[$];
    int handles[$];
    longint point;
    bit accepted;
    for (int index = 0; index < 8; index++) fresh.push_back(coh_port80(random_frame(0, 100)));

    // The re-insert is staged first, and the delete uses the index from RULE_INFO
    stage_rule(port_rule, 3, 60000, 16'h3000 + offset + 1, coh_key(warm));
    u_res.set_hold(1'b1);
    send_frame(warm, 0, 0);
    fork
      foreach (fresh[index]) begin
        int handle;
        coh_send(fresh[index], 0, handle);
        handles.push_back(handle);
      end
      begin
        wait_cycles(offset);
        rule_command(CMD_DELETE, 1'b0, error);
        check(!error, "delete of the port rule refused");
        point = update_point;
      end
      begin
        wait_cycles(150);
        u_res.set_hold(1'b0);
      end
    join
    drain();
    foreach (handles[index]) if (handle_cycle[handles[index]] == point) accepted_at_point++;

    // Insert again right after the commit, then a delete that must see BUSY
    begin
      logic [31:0] status;
      do reg_read(REG_RULE_STATUS, status); while (status[8]);
      model.update_may_run = 1'b0;
      rule_command(CMD_INSERT, 1'b0, error);
      check(!error, "re-insert of the port rule refused");
      point = update_point;
      coh_second_command(CMD_DELETE, point, accepted);
      if (accepted) begin
        wait_update();
        rule_command(CMD_INSERT, 1'b1, error);
      end
      foreach (fresh[index]) send_frame(fresh[index], 0, 0);
      for (int index = 0; index < 8; index++) send_frame(coh_port80(random_frame(0, 100)), 0, 0);
      wait_update();
      foreach (fresh[index]) send_frame(fresh[index], 0, 0);
      drain();
    end
    coh_trials++;
  end
  coh_cases_hit = accepted_at_point;
  check(accepted_at_point > 0, "no header was accepted in the cycle of an update point");
  coh_report();
endtask

function automatic cal_frame_t coh_port80(input cal_frame_t frame);
  cal_frame_t result;
  result = frame;
  result.outer.dst_port = 16'd80;
  return result;
endfunction

// R3, BACK-TO-BACK MISSES
// Eight cold flows of one set are sent on consecutive cycles between hits to other sets
// of the same bank, so that installs wait behind lookups, then mixed with repeats.
// Counts and results must equal the model's.
task automatic test_coh_back_to_back_miss();
  cal_frame_t busy[2][$];
  coh_start(400000);
  coh_setup(16);
  coh_fill_pool();
  for (int parity = 0; parity < 2; parity++) begin
    for (int index = 0; index < 48; index++) busy[parity].push_back(coh_take_parity(parity, -1));
    foreach (busy[parity][index]) send_frame(busy[parity][index], 0, 0);
  end
  drain();
  wait_empty();
  for (int round = 0; round < 10; round++) begin
    int target;
    int parity;
    cal_frame_t crowd[$];
    target = $urandom_range(CACHE_SETS - 1);
    parity = target % 2;
    for (int index = 0; index < 8; index++) crowd.push_back(coh_take(target));
    clear_counters();
    for (int slot = 0; slot < 6; slot++) begin
      send_frame(busy[parity][$urandom_range(busy[parity].size()-1)], 0, 0);
    end
    foreach (crowd[index]) send_frame(crowd[index], 0, 0);
    for (int slot = 0; slot < 30; slot++) begin
      if (round % 2 == 1 && slot % 3 == 0) send_frame(crowd[$urandom_range(crowd.size()-1)], 0, 0);
      else send_frame(busy[parity][$urandom_range(busy[parity].size()-1)], 0, 0);
    end
    drain();
    wait_empty();
    check_counters($sformatf("back_to_back_%0d", round), 1'b1);
    coh_trials++;
  end
  coh_report();
endtask

// R6, LATE MERGE AND THE DRAINED OWNER
// A cold flow is sent once, then six more of it one per cycle starting 0 to 59 cycles
// later, which places them before, during and after its fill. The sweep runs once with
// the result port always ready and once with 70% readiness.
task automatic test_coh_drained_owner_race();
  coh_start(600000);
  coh_setup(16);
  drain();
  wait_empty();
  clear_counters();
  for (int pass = 0; pass < 2; pass++) begin
    u_res.set_ready_percent(pass == 0 ? 100 : 70);
    for (int delay = 0; delay < 60; delay++) begin
      cal_frame_t flow;
      flow = random_frame(0, 100);
      send_frame(flow, 0, 0);
      for (int packet = 0; packet < 6; packet++) send_frame(flow, 0, packet == 0 ? delay : 0);
      drain();
      coh_trials++;
    end
  end
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("drained_owner", 1'b1);
  coh_report();
endtask

// UPDATE AFTER A SEARCH HAS STARTED
// A cold flow misses and a rule that changes its best match is inserted, or its best rule
// deleted, from 0 to 38 cycles later, so that the update point falls while the search
// runs, while the result leaves and around the fill. Headers of the flow sent after the
// commit must get the new rule, which a stale fill installed after all would break.
task automatic test_coh_update_stale_fill();
  coh_start(600000);
  coh_setup(48);
  for (int kind = 0; kind < 2; kind++) begin
    for (int offset = 0; offset < 40; offset += 2) begin
      cal_frame_t flow;
      int index;
      longint point;
      flow = random_frame(0, 100);
      if (kind == 1) coh_exact_rule(flow, 1'b1, index);
      else coh_stage_exact(flow, index);
      send_frame(flow, 0, 0);
      send_frame(flow, 0, offset % 5);
      wait_cycles(offset);
      if (kind == 0) coh_command(CMD_INSERT, point);
      else coh_delete(index, point);
      wait_update();
      for (int packet = 0; packet < 4; packet++) send_frame(flow, 0, 0);
      drain();
      coh_trials++;
    end
  end
  coh_report();
endtask

// DELETED INDEX REUSED
// A flow whose best rule is cached runs at 64-byte line rate (31 of 40 cycles), or at half
// rate in odd trials, while its rule is deleted and the index is at once offered again for
// a rule of another flow. The reuse is retried until the engine takes it, which must not
// happen before the delete has committed. The cached flow must never see the new rule's
// action, and each update must commit within 3,000 cycles.
task automatic test_coh_update_index_reuse();
  int refused;
  coh_start(600000);
  coh_setup(32);
  refused = 0;
  for (int trial = 0; trial < 8; trial++) begin
    cal_frame_t flow;
    cal_frame_t other;
    int index;
    bit traffic_on;
    flow  = random_frame(0, 100);
    other = random_frame(0, 100);
    coh_exact_rule(flow, 1'b1, index);
    send_frame(flow, 0, 0);
    drain();
    traffic_on = 1'b1;
    fork
      begin
        int packet;
        packet = 0;
        while (traffic_on) begin
          send_frame(flow, 0, trial % 2 == 1 ? 1 : (packet % 31 == 30) ? 9 : 0);
          packet++;
        end
      end
      begin
        longint point;
        bit accepted;
        // The delete rewrites RULE_INFO with group 0, which is also the new rule's group
        stage_rule(index, 0, CohTopPriority, 16'h6400 + index, coh_key(other));
        wait_cycles(10 + trial);
        coh_delete(index, point);
        do begin
          coh_second_command(CMD_INSERT, point, accepted);
          if (!accepted) refused++;
        end while (!accepted);
        $display("index_reuse: trial %0d delete at %0d, reuse accepted at %0d", trial, point,
                 update_point);
        wait_update();
        wait_cycles(100);
        traffic_on = 1'b0;
      end
    join
    send_frame(other, 0, 0);
    drain();
    coh_trials++;
  end
  measure("reuse_refused_busy", $sformatf("%0d", refused));
  measure("update_cycles_max", $sformatf("%0d", update_cycles_max));
  check(update_cycles_max <= 3000, $sformatf("update took %0d cycles, above 3000", update_cycles_max
        ));
  check(refused > 0, "no reuse attempt was refused while the delete was in flight");
  coh_report();
endtask
