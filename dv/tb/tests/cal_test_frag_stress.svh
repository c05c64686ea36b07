// RULE UPDATES WHILE FRAGMENTS ARE PARKED
int frag_action_serial = 0;

// Inserts a top rule, retrying while the engine answers BUSY. Returns 1 when it was accepted.
task automatic frag_top_insert(input int index, input cal_key_t key, output bit accepted,
                               output int retries);
  bit error;
  logic [31:0] status;
  stage_rule(index, 0, $urandom_range(65535, 60000), 16'h4000 + (frag_action_serial % 16'h3FFF),
             key);
  frag_action_serial++;
  retries = 0;
  forever begin
    reg_write(REG_RULE_CMD, {30'd0, CMD_INSERT}, error);
    reg_read(REG_RULE_STATUS, status);
    check(model.check_rule_status(status) == "", model.check_rule_status(status));
    if (!error || status[3:0] != STATUS_BUSY) break;
    retries++;
    if (retries > 4000) begin
      fail($sformatf("insert of rule %0d still BUSY after %0d tries", index, retries));
      break;
    end
    wait_cycles($urandom_range(6));
  end
  accepted = !error;
endtask

task automatic test_frag_update_churn();
  cal_frame_t warm[$];
  int         top_rule[string];  // top rule of a flow key
  int         free_index[$];
  int         rounds;
  int         commands;
  int         reuses;
  int         busy_retries;
  int         held_rounds;
  int         orphans;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
  frag_setup(15, 200);
  for (int index = 0; index < 24; index++) warm.push_back(random_frame(50, 60));
  frag_rules(warm, 48);
  for (int index = 100; index < 400; index++) free_index.push_back(index);
  foreach (warm[index]) send_frame(warm[index], 0, 0);
  drain();
  clear_counters();
  u_res.set_ready_percent(85);
  commands = 0;
  reuses = 0;
  busy_retries = 0;
  held_rounds = 0;
  orphans = 0;

  for (int round = 0; round < rounds; round++) begin
    cal_frame_t round_flows[$];
    bit         hold;
    int         command_at;
    int         second_at;

    // Two cached flows and two new ones, each a datagram mixed with unfragmented headers
    for (int index = 0; index < 2; index++) round_flows.push_back(warm[$urandom_range(warm.size() - 1)]);
    for (int index = 0; index < 2; index++) round_flows.push_back(random_frame(50, 60));
    foreach (round_flows[flow]) begin
      frag_datagram_t datagram;
      int order[$];
      datagram = frag_split(round_flows[flow], 1'b0, 0, $urandom_range(5, 3));
      for (int piece = 0; piece < datagram.offsets.size(); piece++) order.push_back(piece);
      frag_shuffle(order);
      foreach (order[position]) begin
        frag_batch_add(frag_bytes(datagram, order[position]), 0, flow);
        if ($urandom_range(2) == 0) frag_batch_add(build(round_flows[flow]), 0, flow);
      end
    end

    // A series without a first fragment in every fourth round, left to time out
    if (round % 4 == 1) begin
      frag_datagram_t datagram;
      datagram = frag_split(random_frame(50, 60), 1'b0, 0, $urandom_range(4, 3));
      for (int piece = 1; piece < datagram.offsets.size(); piece++) begin
        frag_batch_add(frag_bytes(datagram, piece), 0, 9);
        orphans++;
      end
    end

    hold = round % 3 == 2;
    if (hold) held_rounds++;
    command_at = $urandom_range(60);
    second_at  = -1;
    if ($urandom_range(1) == 0) second_at = $urandom_range(80, 1);
    fork
      frag_batch_send(6);
      begin
        wait_cycles(command_at);
        for (int step = 0; step < 2; step++) begin
          cal_frame_t flow;
          cal_key_t   key;
          string      name;
          bit         error;
          bit         accepted;
          int         retries;
          int         choice;
          if (step == 1 && second_at < 0) break;
          if (step == 1) wait_cycles(second_at);
          flow = round_flows[$urandom_range(round_flows.size() - 1)];
          key  = key_of(build(flow), 0);
          name = $sformatf("%h", key);
          commands++;
          if (!top_rule.exists(name)) begin
            int index;
            index = free_index.pop_front();
            frag_top_insert(index, key, accepted, retries);
            busy_retries += retries;
            if (accepted) begin
              top_rule[name] = index;
              wait_update();
            end else begin
              free_index.push_back(index);
            end
          end else begin
            int index;
            index  = top_rule[name];
            choice = $urandom_range(2);
            reg_set(REG_RULE_INFO, {20'd0, 12'(index)});
            rule_command(CMD_DELETE, choice == 0, error);
            check(!error, $sformatf("delete of rule %0d refused", index));
            top_rule.delete(name);
            if (choice == 0) begin
              free_index.push_back(index);
            end else begin
              // The index is reused at once, while the delete's scrub may still run
              cal_key_t other;
              other = key_of(build(round_flows[$urandom_range(round_flows.size() - 1)]), 0);
              if (choice == 2 && !top_rule.exists($sformatf("%h", other))) begin
                key  = other;
                name = $sformatf("%h", key);
              end
              frag_top_insert(index, key, accepted, retries);
              busy_retries += retries;
              reuses++;
              if (accepted) begin
                top_rule[name] = index;
              end else begin
                free_index.push_back(index);
              end
              wait_update();
            end
          end
        end
      end
      begin
        if (hold) begin
          wait_cycles($urandom_range(40));
          u_res.set_hold(1'b1);
          wait_cycles($urandom_range(400, 100));
          u_res.set_hold(1'b0);
        end
      end
    join
    frag_unclaim_all();
    drain();
  end

  u_res.set_hold(1'b0);
  drain();
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("frag_update_churn", 1'b0);
  frag_report();
  measure("frag_churn_commands", $sformatf("%0d", commands));
  measure("frag_churn_index_reuses", $sformatf("%0d", reuses));
  measure("frag_churn_busy_retries", $sformatf("%0d", busy_retries));
  measure("frag_churn_held_rounds", $sformatf("%0d", held_rounds));
  measure("frag_firsts_in_update", $sformatf("%0d", model.frag_firsts_in_update));
  check(model.frag_firsts_in_update > 0, "no first fragment was accepted during an update");
  check(reuses > 0, "no index was reused");
  check(model.frag.timeouts_seen == orphans, $sformatf(
        "%0d fragments timed out, %0d parked without a first fragment", model.frag.timeouts_seen,
        orphans));
endtask

// TIMEOUT REGISTERS CHANGED WHILE SERIES LIVE
typedef struct {
  int prescale;
  int timeout;
} frag_config_t;

// Sends complete datagrams, datagrams whose first fragment is held back, and datagrams without
// one. Returns the pieces parked in series that get no first fragment.
task automatic frag_config_batch(input cal_frame_t flows[$], input int complete, input int late,
                                 input int orphans, inout frag_datagram_t held[$],
                                 output int parked);
  parked = 0;
  for (int index = 0; index < complete + late + orphans; index++) begin
    frag_datagram_t datagram;
    int order[$];
    datagram = frag_split(flows[$urandom_range(flows.size() - 1)], 1'b0, 0, $urandom_range(5, 3));
    for (int piece = 0; piece < datagram.offsets.size(); piece++) begin
      if (index < complete || piece != 0) order.push_back(piece);
    end
    frag_shuffle(order);
    foreach (order[position]) frag_batch_add(frag_bytes(datagram, order[position]), 0, index);
    if (index >= complete + late) parked += datagram.offsets.size() - 1;
    else if (index >= complete) held.push_back(datagram);
  end
  frag_batch_send(2);
endtask

function automatic longint frag_series_expire_min(input frag_datagram_t datagram);
  cal_frag_info_t info;
  info = frag_info(datagram.frame, 1'b0, 0);
  foreach (model.frag.entries[index]) begin
    if (model.frag.entries[index].key == info.series && !model.frag.entries[index].timed_out) begin
      return model.frag.entries[index].expire_min;
    end
  end
  return -1;
endfunction

task automatic test_frag_timeout_change();
  cal_frame_t   flows[$];
  frag_config_t configs[$];
  int           rounds;
  int           expected;
  int           late_sent;
  int           below_age;
  int           shorter;
  int           longer;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 16;

  // Fixed transitions first, then random ones with lifetimes of 300 to 4,000 cycles
  configs.push_back('{prescale: 15, timeout: 60});
  configs.push_back('{prescale: 3, timeout: 60});
  configs.push_back('{prescale: 63, timeout: 20});
  configs.push_back('{prescale: 63, timeout: 5});
  configs.push_back('{prescale: 7, timeout: 200});
  configs.push_back('{prescale: 0, timeout: 1000});
  configs.push_back('{prescale: 383, timeout: 2});
  while (configs.size() < rounds + 1) begin
    frag_config_t config_value;
    if ($urandom_range(1) == 0) config_value.prescale = $urandom_range(15);
    else config_value.prescale = $urandom_range(400);
    config_value.timeout  = $urandom_range(2000, 1);
    if (config_value.timeout * (config_value.prescale + 1) >= 300 &&
        config_value.timeout * (config_value.prescale + 1) <= 4000) begin
      configs.push_back(config_value);
    end
  end

  frag_setup(configs[0].prescale, configs[0].timeout);
  for (int index = 0; index < 32; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 48);
  clear_counters();
  u_res.set_ready_percent(100);
  model.frag.sweep_checked = 1'b1;
  expected = 0;
  late_sent = 0;
  below_age = 0;
  shorter = 0;
  longer = 0;

  for (int round = 0; round < rounds; round++) begin
    frag_config_t   old_config;
    frag_config_t   new_config;
    frag_datagram_t held[$];
    frag_datagram_t none[$];
    int             parked;
    int             delay;
    longint         start;
    longint         freed;
    old_config = configs[round];
    new_config = configs[round+1];

    // Series under the old values, then the write while they are parked
    frag_config_batch(flows, 2, 2, 2, held, parked);
    expected += parked;
    frag_accepted(start);
    delay = old_config.timeout * (old_config.prescale + 1) / 2 - 120;
    if (delay < 10) delay = 10;

    // The third pair cuts the timeout below the age of the parked series, so it waits longest
    if (round != 2) delay = $urandom_range(delay, 10);
    wait_cycles(delay);
    if ((cycle - start) / (old_config.prescale + 1) > new_config.timeout) below_age++;
    if (new_config.timeout * (new_config.prescale + 1) < old_config.timeout * (old_config.prescale + 1)) shorter++;
    else longer++;
    // A larger value goes first, because a smaller one may expire series at once
    if (new_config.timeout > old_config.timeout) begin
      reg_set(REG_FRAG_TIMEOUT, new_config.timeout);
      reg_set(REG_FRAG_PRESCALE, new_config.prescale);
    end else begin
      reg_set(REG_FRAG_PRESCALE, new_config.prescale);
      reg_set(REG_FRAG_TIMEOUT, new_config.timeout);
    end

    // Held-back first fragments, where the widened lifetime still decides them
    foreach (held[index]) begin
      longint expire_min;
      expire_min = frag_series_expire_min(held[index]);
      if (expire_min > cycle + 60 + CAL_FRAG_D_OFFSET) begin
        frag_send(held[index], 0, 0);
        late_sent++;
      end else begin
        expected += held[index].offsets.size() - 1;
      end
    end

    // Series under the new values alone
    frag_config_batch(flows, 2, 0, 2, none, parked);
    expected += parked;
    frag_unclaim_all();
    drain();

    // Every series of the round closed or freed before the next write. A series whose pieces
    // left with FRAG_TIMEOUT was freed, and a complete one is closed once its results are out.
    wait_cycles(CAL_FRAG_WRITEBACK_SLACK + 16);
    freed = cycle;
    foreach (model.frag.entries[index]) begin
      cal_frag_series series;
      series = model.frag.entries[index];
      if (series.freed_seen < 0 && !series.surely_closed(cycle) && series.free_max > freed) begin
        freed = series.free_max;
      end
    end
    while (cycle <= freed) @(posedge clk);
  end

  model.frag.sweep_checked = 1'b0;
  frag_finish("frag_timeout_change");
  measure("frag_config_rounds", $sformatf("%0d shorter %0d longer %0d below_age %0d", rounds,
                                          shorter, longer, below_age));
  measure("frag_late_firsts", $sformatf("%0d", late_sent));
  check(model.frag.timeouts_seen == expected, $sformatf(
        "%0d fragments timed out, %0d parked without a first fragment", model.frag.timeouts_seen,
        expected));
  check(below_age > 0 && shorter > 0 && longer > 0 && late_sent > 0,
        "a kind of register change was not reached");
endtask

// SERIES KEYS THAT DIFFER IN ONE BYTE
// Changes byte position of the 38-byte series key: addresses, ID and protocol.
function automatic cal_frame_t frag_key_byte(input cal_frame_t frame, input int position,
                                             input logic [7:0] value);
  cal_frame_level_t level;
  level = frame.outer;
  if (position < 16) level.src_addr[8*(15-position)+:8] = value;
  else if (position < 32) level.dst_addr[8*(31-position)+:8] = value;
  else if (position < 36) level.fragment_id[8*(35-position)+:8] = value;
  else level.protocol = value;
  frame.outer = level;
  return frame;
endfunction

function automatic logic [7:0] frag_key_value(input cal_frame_t frame, input int position);
  cal_frame_level_t level;
  level = frame.outer;
  if (position < 16) return level.src_addr[8*(15-position)+:8];
  if (position < 32) return level.dst_addr[8*(31-position)+:8];
  if (position < 36) return level.fragment_id[8*(35-position)+:8];
  return level.protocol;
endfunction

function automatic int frag_series_set(input cal_frame_t frame);
  return model.frag_set(frag_info(frame, 1'b0, 0).series);
endfunction

// Pieces at fixed offsets, with the fragment ID kept
function automatic frag_datagram_t frag_layout(input cal_frame_t frame, input int pieces);
  frag_datagram_t datagram;
  int offset;
  datagram.frame = frame;
  datagram.inner = 1'b0;
  datagram.port = 0;
  datagram.set = frag_series_set(frame);
  datagram.claim = -1;
  offset = 0;
  for (int piece = 0; piece < pieces; piece++) begin
    int payload;
    if (piece == pieces - 1) payload = $urandom_range(160, 48);
    else payload = 8 * $urandom_range(20, 6);
    datagram.offsets.push_back(offset);
    datagram.payloads.push_back(payload);
    offset += payload / 8;
  end
  return datagram;
endfunction

// Base and variant differ in one series key byte and share their pieces. The middle pieces of
// both park first, then the first fragments come, then the last pieces.
task automatic frag_pair_send(input frag_datagram_t base, input frag_datagram_t variant,
                              input bit next_header);
  int order[$];
  int last;
  last = base.offsets.size() - 1;
  for (int piece = 1; piece < last; piece++) order.push_back(piece);
  frag_shuffle(order);
  foreach (order[position]) begin
    if (next_header && position == 0) begin
      // Same IPv6 series, other next header, which is not part of the key
      cal_frame_t other;
      other = base.frame;
      other.outer.protocol = base.frame.outer.protocol == 8'd6 ? 8'd17 : 8'd6;
      send(frag_piece(other, 1'b0, base.offsets[order[position]], base.payloads[order[position]],
                      1'b1), 0, 0);
    end else begin
      frag_send(base, order[position], 0);
    end
    frag_send(variant, order[position], $urandom_range(1));
  end
  if ($urandom_range(1) == 0) begin
    frag_send(base, 0, 0);
    frag_send(variant, 0, 0);
  end else begin
    frag_send(variant, 0, 0);
    frag_send(base, 0, 0);
  end
  frag_send(variant, last, $urandom_range(2));
  frag_send(base, last, 0);
endtask

task automatic test_frag_key_bytes();
  int rounds;
  int rule;
  int pairs;
  int same_set;
  int next_header;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
  frag_setup(15, 200);
  load_masks(1);
  clear_counters();
  u_res.set_ready_percent(70);
  rule = 0;
  pairs = 0;
  same_set = 0;
  next_header = 0;

  for (int round = 0; round < rounds; round++) begin
    for (int position = 0; position < 38; position++) begin
      cal_frame_t     base;
      cal_frame_t     variant;
      frag_datagram_t base_datagram;
      frag_datagram_t variant_datagram;
      bit             ipv4;
      bit             error;
      int             start;
      int             found;

      // IPv4 only where its key has the byte: the low address bytes, the low ID bytes and the
      // protocol. The version byte pairs an IPv4 series with protocol 0 and an IPv6 series of
      // the same addresses and ID.
      ipv4 = 1'b0;
      if (position == 36 || position == 37) ipv4 = 1'b1;
      else if ((position % 16 >= 12 && position < 32) || position >= 34) ipv4 = $urandom_range(1);
      base = random_frame(ipv4 ? 0 : 100, 50);
      base.outer.fragment_id = $urandom();
      if (ipv4) base.outer.fragment_id[31:16] = 16'd0;
      if (position == 37) base.outer.protocol = 8'd0;

      if (position == 37) begin
        variant = base;
        variant.outer.l3 = FRAME_L3_IPV6;
        variant.outer.protocol = 8'd17;
        variant.outer.src_port = 16'($urandom_range(65535, 1024));
        variant.outer.dst_port = 16'($urandom_range(1023, 1));
        found = frag_series_set(variant) == frag_series_set(base);
      end else begin
        // A value of the byte that keeps the series in the same set
        found = 0;
        start = $urandom_range(254, 0);
        for (int step = 0; step < 255 && !found; step++) begin
          logic [7:0] value;
          value = frag_key_value(base, position) ^ 8'((start + step) % 255 + 1);
          if (position == 36 && (value == 8'd47 || value == 8'd0)) continue;
          variant = frag_key_byte(base, position, value);
          if (frag_series_set(variant) == frag_series_set(base)) found = 1;
        end
        if (!found) variant = frag_key_byte(base, position, frag_key_value(base, position) ^ 8'h01);
        variant.outer.src_port = 16'($urandom_range(65535, 1024));
      end
      same_set += found;

      // Exact rules with their own actions, so that a piece given the other series' result shows
      rule_insert(rule, 0, 65535, 16'h3000 + rule, key_of(build(base), 0), error);
      check(!error, $sformatf("insert of rule %0d refused", rule));
      rule++;
      rule_insert(rule, 0, 65535, 16'h3000 + rule, key_of(build(variant), 0), error);
      check(!error, $sformatf("insert of rule %0d refused", rule));
      rule++;

      base_datagram = frag_layout(base, $urandom_range(5, 3));
      variant_datagram = base_datagram;
      variant_datagram.frame = variant;
      variant_datagram.set = frag_series_set(variant);
      frag_pair_send(base_datagram, variant_datagram, base.outer.l3 == FRAME_L3_IPV6);
      if (base.outer.l3 == FRAME_L3_IPV6) next_header++;
      pairs++;
      drain();
      wait_cycles(80);
    end
  end
  frag_finish("frag_key_bytes");
  measure("frag_key_pairs", $sformatf("%0d same_set %0d next_header %0d", pairs, same_set,
                                      next_header));
  check(same_set >= pairs - 2 * rounds, $sformatf("only %0d of %0d pairs shared a set", same_set,
                                                   pairs));
  check(model.frag.timeouts_seen == 0, "a fragment timed out");
endtask
