// FIRST FRAGMENTS WITH A SERIES KEY CUT BY THE FRAME OR THE WINDOW
localparam int KeyCutInnerPort = 1;

// Probe on any port. The model's parse of the header is checked for the intended code and
// marking, so that a changed frame builder cannot turn a case into another one.
task automatic key_cut_probe(input cal_bytes_t bytes, input int port, input int frame_len,
                             input cal_exc_e code, input bit marked, input bit wait_series,
                             input string name);
  cal_parse_t parse;
  int length;
  length = frame_len < 0 ? bytes.size() : frame_len;
  parse = model.parse(window(bytes), length, 1'b0, PORT_WIDTH'(port));
  check(parse.exception == code && parse.frag.is_fragment == marked, $sformatf(
        "%s: model parses exception %0d marked %0d, the case needs %0d %0d", name,
        parse.exception, parse.frag.is_fragment, code, marked));
  while (free_handles.size() == 0 || u_hdr.items.size() > 8) @(posedge clk);
  frag_probe_handle.push_back(free_handles[0]);
  frag_probe_code.push_back(wait_series ? EXC_NONE : code);
  frag_probe_wait.push_back(wait_series);
  frag_probe_name.push_back(name);
  send(bytes, port, $urandom_range(4), frame_len);
endtask

// A cut first fragment and then a later piece of the same datagram. An unmarked first leaves
// the later piece parked until its series times out, and a marked one gives it its own code.
task automatic key_cut_pair(input cal_bytes_t first, input int first_len, input cal_exc_e code,
                            input bit marked, input cal_bytes_t later, input int port,
                            input string name);
  key_cut_probe(first, port, first_len, code, marked, 1'b0, {name, " first"});
  wait_cycles($urandom_range(24));
  key_cut_probe(later, port, -1, EXC_NONE, 1'b1, 1'b1, {name, " later piece"});
endtask

function automatic cal_frame_t key_cut_tunnel(input cal_tunnel_e tunnel, input int outer_ipv6,
                                              input int inner_ipv6);
  cal_frame_t frame;
  frame = default_frame();
  frame.outer = random_level(outer_ipv6, 0);
  frame.tunnel = tunnel;
  frame.vni = 24'($urandom());
  frame.inner = random_level(inner_ipv6, 50);
  return frame;
endfunction

// Draws inner source addresses until the series lands in a set with room, and claims it.
// The fragment ID stays as set, zero included.
function automatic int key_cut_place_inner(inout cal_frame_t frame);
  cal_frag_info_t info;
  int sure;
  int maybe;
  int set;
  forever begin
    if (frame.inner.l3 == FRAME_L3_IPV4) frame.inner.src_addr = {96'd0, 8'd10, 24'($urandom())};
    else frame.inner.src_addr = {32'h2001_0db8, $urandom(), $urandom(), $urandom()};
    info = frag_info(frame, 1'b1, KeyCutInnerPort);
    set = model.frag_set(info.series);
    model.frag.set_load(set, cycle, sure, maybe);
    sure += frag_claimed(set);
    if (sure + maybe <= FragQuietWays) begin
      void'(frag_claim(set));
      return set;
    end
  end
endfunction

// A set that holds no series and no claim, claimed for the caller
function automatic int key_cut_empty_set();
  int sure;
  int maybe;
  int set;
  do begin
    set = $urandom_range(FRAG_SETS - 1);
    model.frag.set_load(set, cycle, sure, maybe);
  end while (sure + maybe + frag_claimed(set) != 0);
  void'(frag_claim(set));
  return set;
endfunction

task automatic test_frag_key_cut();
  cal_frame_t flows[$];
  frag_setup(15, 200);
  set_port(KeyCutInnerPort, PROFILE_INNER, RssAllFourTuple);
  for (int index = 0; index < 8; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 16);
  clear_counters();

  for (int round = 0; round < 2; round++) begin
    u_res.set_ready_percent(round == 0 ? 100 : 60);

    // Outer IPv4 cut inside its fixed 20 bytes
    for (int index = 0; index < 3; index++) begin
      frag_datagram_t datagram;
      int l3;
      datagram = frag_split(random_frame(0, 50), 1'b0, 0, 3);
      l3 = fragment_l3_start(datagram.frame, 1'b0);
      key_cut_pair(frag_bytes(datagram, 0), l3 + (index == 0 ? 12 : $urandom_range(19, 1)),
                   EXC_TRUNCATED, 1'b0, frag_bytes(datagram, 1), 0, "outer IPv4 cut");
    end

    // Outer IPv6 cut inside the Fragment header at bytes 54 to 61
    for (int frame_len = 55; frame_len <= 61; frame_len++) begin
      frag_datagram_t datagram;
      datagram = frag_split(random_frame(100, 50), 1'b0, 0, 3);
      key_cut_pair(frag_bytes(datagram, 0), frame_len, EXC_TRUNCATED, 1'b0,
                   frag_bytes(datagram, 1), 0, $sformatf("outer IPv6 cut at %0d", frame_len));
    end

    // Inner IPv4 cut inside its fixed 20 bytes, and inner IPv6 inside its Fragment header
    for (int tunnel = TUNNEL_VXLAN; tunnel <= TUNNEL_NVGRE; tunnel++) begin
      for (int inner_ipv6 = 0; inner_ipv6 <= 100; inner_ipv6 += 100) begin
        frag_datagram_t datagram;
        int l3;
        int cut;
        datagram = frag_split(key_cut_tunnel(cal_tunnel_e'(tunnel), inner_ipv6 != 0 ? 0 : 30,
                                             inner_ipv6), 1'b1, KeyCutInnerPort, 3);
        l3 = fragment_l3_start(datagram.frame, 1'b1);
        cut = inner_ipv6 != 0 ? l3 + 40 + $urandom_range(7, 1) : l3 + $urandom_range(19, 1);
        key_cut_pair(frag_bytes(datagram, 0), cut, EXC_TRUNCATED, 1'b0, frag_bytes(datagram, 1),
                     KeyCutInnerPort, $sformatf("inner v%0d cut in tunnel %0d",
                                                inner_ipv6 != 0 ? 6 : 4, tunnel));
      end
    end

    // Inner IPv4 at byte 112, its destination past the window. The datagram's destination is
    // 0.0.0.0, and its later piece comes in a layout that puts the inner header at byte 84.
    begin
      cal_frame_t readable;
      cal_frame_t beyond;
      readable = key_cut_tunnel(TUNNEL_VXLAN, 100, 0);
      readable.outer.ipv6_extensions = 0;
      readable.inner.dst_addr = '0;
      readable.inner.fragment_id = 32'(frag_next_id);
      frag_next_id++;
      void'(key_cut_place_inner(readable));
      beyond = readable;
      beyond.outer.ipv6_extensions = 1;
      beyond.outer.ipv6_ext_len = 2;
      beyond.inner.tags = 1;
      check(fragment_l3_start(beyond, 1'b1) == 112, "inner IPv4 not at byte 112");
      key_cut_pair(frag_piece(beyond, 1'b1, 0, 64, 1'b1), -1, EXC_L4_BEYOND, 1'b0,
                   frag_piece(readable, 1'b1, 8, 48, 1'b1), KeyCutInnerPort,
                   "inner IPv4 at 112");
    end

    // Inner IPv6 Fragment header at byte 124, its ID past the window. The datagram's ID is
    // zero, and its later piece comes with the Fragment header at byte 104.
    begin
      cal_frame_t readable;
      cal_frame_t beyond;
      readable = key_cut_tunnel(TUNNEL_VXLAN, 0, 100);
      readable.inner.fragment_id = '0;
      void'(key_cut_place_inner(readable));
      beyond = readable;
      beyond.outer.ipv4_option_words = 5;
      check(fragment_l3_start(beyond, 1'b1) == 84, "inner IPv6 not at byte 84");
      key_cut_pair(frag_piece(beyond, 1'b1, 0, 64, 1'b1), -1, EXC_L4_BEYOND, 1'b0,
                   frag_piece(readable, 1'b1, 8, 48, 1'b1), KeyCutInnerPort,
                   "inner IPv6 Fragment header at 124");
    end

    // Three parked series and a cut first fragment in one set, then a new series there
    for (int version = 4; version <= 6; version += 2) begin
      frag_datagram_t crowd[$];
      frag_datagram_t datagram;
      int set;
      int cut;
      set = key_cut_empty_set();
      datagram = frag_split(random_frame(version == 6 ? 100 : 0, 50), 1'b0, 0, 3);
      for (int index = 0; index < 5; index++) crowd.push_back(frag_in_set(datagram, set));
      for (int index = 0; index < 3; index++) begin
        key_cut_probe(frag_bytes(crowd[index], 1), 0, -1, EXC_NONE, 1'b1, 1'b1,
                      $sformatf("parked piece %0d of set %0d", index, set));
      end
      cut = fragment_l3_start(crowd[3].frame, 1'b0) + (version == 6 ? 43 : 12);
      key_cut_probe(frag_bytes(crowd[3], 0), 0, cut, EXC_TRUNCATED, 1'b0, 1'b0,
                    $sformatf("cut first in set %0d", set));
      wait_cycles($urandom_range(24));
      key_cut_probe(frag_bytes(crowd[4], 0), 0, -1, EXC_NONE, 1'b1, 1'b0,
                    $sformatf("fourth series in set %0d", set));
    end

    // Options cut by the frame after readable fixed bytes: marked, and the code is the result
    for (int words = 1; words <= 3; words++) begin
      frag_datagram_t datagram;
      cal_frame_t frame;
      int l3;
      frame = random_frame(0, 50);
      frame.outer.ipv4_option_words = words;
      datagram = frag_split(frame, 1'b0, 0, 3);
      l3 = fragment_l3_start(datagram.frame, 1'b0);
      key_cut_pair(frag_bytes(datagram, 0), l3 + 20 + $urandom_range(4 * words - 1),
                   EXC_TRUNCATED, 1'b1, frag_bytes(datagram, 1), 0, "outer IPv4 options cut");
    end
    for (int tunnel = TUNNEL_VXLAN; tunnel <= TUNNEL_NVGRE; tunnel++) begin
      frag_datagram_t datagram;
      cal_frame_t frame;
      int l3;
      frame = key_cut_tunnel(cal_tunnel_e'(tunnel), 30, 0);
      frame.inner.ipv4_option_words = 2;
      datagram = frag_split(frame, 1'b1, KeyCutInnerPort, 3);
      l3 = fragment_l3_start(datagram.frame, 1'b1);
      key_cut_pair(frag_bytes(datagram, 0), l3 + 20 + $urandom_range(7), EXC_TRUNCATED, 1'b1,
                   frag_bytes(datagram, 1), KeyCutInnerPort,
                   $sformatf("inner IPv4 options cut in tunnel %0d", tunnel));
    end

    // Inner IPv4 at byte 108 whose options run past the window
    begin
      cal_frame_t readable;
      cal_frame_t beyond;
      readable = key_cut_tunnel(TUNNEL_VXLAN, 100, 0);
      readable.outer.ipv6_extensions = 0;
      readable.inner.ipv4_option_words = 1;
      readable.inner.fragment_id = 32'(frag_next_id);
      frag_next_id++;
      void'(key_cut_place_inner(readable));
      beyond = readable;
      beyond.outer.ipv6_extensions = 1;
      beyond.outer.ipv6_ext_len = 2;
      check(fragment_l3_start(beyond, 1'b1) == 108, "inner IPv4 not at byte 108");
      key_cut_pair(frag_piece(beyond, 1'b1, 0, 64, 1'b1), -1, EXC_L4_BEYOND, 1'b1,
                   frag_piece(readable, 1'b1, 8, 48, 1'b1), KeyCutInnerPort,
                   "inner IPv4 options past the window");
    end

    // Bad version and IHL below 5 in a readable fixed header. The later piece starts past the
    // end of the first one by either reading of IHL * 4, so it overlaps nothing.
    for (int variant = 0; variant < 3; variant++) begin
      frag_datagram_t datagram;
      cal_bytes_t first;
      cal_frame_t frame;
      bit inner;
      int port;
      int l3;
      inner = variant == 2;
      port = inner ? KeyCutInnerPort : 0;
      frame = inner ? key_cut_tunnel(TUNNEL_NVGRE, 0, 0) : random_frame(0, 50);
      datagram = frag_split(frame, inner, port, 3);
      first = frag_bytes(datagram, 0);
      l3 = fragment_l3_start(datagram.frame, inner);
      first[l3] = variant == 1 ? 8'h43 : 8'h55;
      key_cut_pair(first, -1, EXC_BAD_IP, 1'b1,
                   frag_piece(datagram.frame, inner, datagram.offsets[1] + 2, 48, 1'b1), port,
                   $sformatf("bad version or IHL, variant %0d", variant));
    end

    frag_rules_round_end();
  end
  frag_finish("frag_key_cut");
  check(model.frag.timeouts_seen == 44, $sformatf(
        "%0d fragments timed out, 44 parked behind unmarked first fragments",
        model.frag.timeouts_seen));
endtask
