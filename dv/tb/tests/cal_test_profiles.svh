// RUN-TIME PROFILES AND RSS DOUBLE BUFFER
function automatic cal_frame_t profile_frame();
  /* verilator no_inline_task */
  cal_frame_t frame;
  int kind;
  frame = random_frame(40, 50);
  kind  = $urandom_range(9);
  if (kind < 3) begin
    frame.tunnel = TUNNEL_VXLAN;
    if ($urandom_range(1) != 0) frame.vxlan_port = 16'd4789;
    else frame.vxlan_port = 16'd8472;
    frame.vni = 24'($urandom());
    frame.inner = random_level(40, 50);
  end else if (kind < 5) begin
    frame.tunnel = TUNNEL_NVGRE;
    frame.vni = 24'($urandom());
    frame.inner = random_level(40, 50);
  end else if (kind == 5) begin
    frame.outer.l3 = FRAME_L3_NONE;
    frame.outer.ethertype = 16'h88CC;
  end
  frame.outer.tags = $urandom_range(2);
  frame.inner.tags = $urandom_range(2);
  return frame;
endfunction

// Writes random port settings, and now and then the VxLAN port, while traffic runs.
task automatic port_churn(input int writes, input int spacing);
  for (int write = 0; write < writes; write++) begin
    wait_cycles($urandom_range(spacing));
    if (write % 10 == 9) begin
      if ($urandom_range(1) != 0) reg_set(REG_VXLAN_PORT, 32'd4789);
      else reg_set(REG_VXLAN_PORT, 32'd8472);
    end else begin
      set_port($urandom_range(NUM_PORTS - 1), cal_profile_e'($urandom_range(3)), 5'($urandom()));
    end
  end
endtask

task automatic test_profiles();
  cal_frame_t frames    [$];
  bit         error;
  int         index;
  cal_key_t   meta_mask;
  setup_engine();

  // Group 0 shows the key's meta field, group 1 holds exact keys under every profile
  meta_mask = '0;
  meta_mask.meta = '1;
  group_mask(0, meta_mask);
  group_mask(1, ~cal_key_t'(0));
  for (int frame = 0; frame < 64; frame++) frames.push_back(profile_frame());
  index = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int profile = 0; profile < 4; profile++) begin
      for (int l3 = 0; l3 < 3; l3++) begin
        for (int tunnel = 0; tunnel < 3; tunnel++) begin
          cal_key_t value;
          value = '0;
          value.meta = {2'(port), 2'(profile), 2'(l3), 2'(tunnel)};
          rule_insert(index, 0, 10, 16'h2000 + value.meta, value, error);
          index++;
        end
      end
    end
  end
  for (int profile = 0; profile < 3; profile++) begin
    set_port(0, cal_profile_e'(profile), 5'b11111);
    for (int frame = 0; frame < 24; frame++) begin
      insert_from_key(index, 1, key_of(build(frames[frame]), 0), error);
      index++;
    end
  end

  // Traffic on all ports while port settings change
  u_res.set_ready_percent(80);
  fork
    port_churn(200, 40);
    begin
      for (int packet = 0; packet < 6000; packet++) begin
        int frame_index;
        int port;
        int gap;
        frame_index = $urandom_range(frames.size() - 1);
        port = $urandom_range(NUM_PORTS - 1);
        gap = 0;
        if ($urandom_range(3) == 0) gap = $urandom_range(4);
        send_frame(frames[frame_index], port, gap);
      end
    end
  join
  drain();
  u_res.set_ready_percent(100);

  // Commit followed at once by shadow writes with headers held in the pipeline
  for (int port = 0; port < NUM_PORTS; port++) set_port(port, PROFILE_OUTER, RssAllFourTuple);
  for (int round = 0; round < 4; round++) begin
    int busy_before;
    busy_before = rss_busy_seen;
    u_res.set_hold(1'b1);
    fork
      for (int packet = 0; packet < 60; packet++)
      send_frame(frames[$urandom_range(frames.size()-1)], 0, 0);
    join_none
    wait_cycles(20 + 10 * round);
    for (int word = 0; word < RSS_TABLE_WORDS; word++) begin
      reg_set(REG_RSS_TABLE0 + 12'(4 * word), $urandom() & 32'h7F7F_7F7F);
    end
    reg_set(REG_RSS_KEY0, $urandom());
    reg_set(REG_RSS_CTRL, 32'h1);
    for (int word = 0; word < RSS_TABLE_WORDS; word++) begin
      reg_set(REG_RSS_TABLE0 + 12'(4 * word), $urandom() & 32'h7F7F_7F7F);
    end
    reg_set(REG_RSS_KEY0 + 12'(4 * $urandom_range(RSS_KEY_WORDS - 1)), $urandom());
    measure($sformatf("rss_busy_round%0d", round), $sformatf("%0d", rss_busy_seen - busy_before));
    u_res.set_hold(1'b0);
    wait fork;
    drain();
    for (int word = 0; word < RSS_TABLE_WORDS; word++) begin
      reg_set(REG_RSS_TABLE0 + 12'(4 * word), $urandom() & 32'h7F7F_7F7F);
    end
  end
  measure("rss_busy_writes", $sformatf("%0d", rss_busy_seen));
  check(rss_busy_seen > 0, "no shadow write saw BUSY after a commit with headers held");
endtask
