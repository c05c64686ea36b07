// Parser unit testbench: case frames and their mutants under every port configuration.
module tb_parser;
  import cal_pkg::*;
  import tb_parser_pkg::*;

  localparam int unsigned CONFIGS = 128;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    logic [HDR_WIDTH-1:0] data;
    int                   frame_len;
    bit                   mac_error;
    string                name;
  } stimulus_t;

  typedef struct {
    cal_parse_t    parse;
    cal_sideband_t sideband;
    longint        advance;   // advancing edges before the accepting one
    string         name;
    stimulus_t     stimulus;
  } expect_t;


  logic                                clk;
  logic                                rst_n;
  logic                                pipe_hold;
  logic                                hdr_accept;
  logic          [      HDR_WIDTH-1:0] hdr_data;
  logic          [   HANDLE_WIDTH-1:0] hdr_handle;
  logic          [FRAME_LEN_WIDTH-1:0] hdr_frame_len;
  logic          [     PORT_WIDTH-1:0] hdr_port;
  logic                                hdr_mac_error;
  cal_cfg_t                            cfg;
  logic                                hash_rss_bank;
  logic                                update_epoch;
  logic          [                7:0] parser_valid_stages;
  logic          [                7:0] parser_epoch_stages;
  logic                                parser_valid_s7;
  cal_parse_t                          parser_result_s7;
  cal_sideband_t                       parser_sideband_s7;

  cal_parser u_parser (
      .clk                (clk),
      .rst_n              (rst_n),
      .pipe_hold          (pipe_hold),
      .hdr_accept         (hdr_accept),
      .hdr_data           (hdr_data),
      .hdr_handle         (hdr_handle),
      .hdr_frame_len      (hdr_frame_len),
      .hdr_port           (hdr_port),
      .hdr_mac_error      (hdr_mac_error),
      .cfg                (cfg),
      .hash_rss_bank      (hash_rss_bank),
      .update_epoch       (update_epoch),
      .parser_valid_stages(parser_valid_stages),
      .parser_epoch_stages(parser_epoch_stages),
      .parser_valid_s7    (parser_valid_s7),
      .parser_result_s7   (parser_result_s7),
      .parser_sideband_s7 (parser_sideband_s7)
  );

  // CLOCK
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SCOREBOARD
  expect_t expected[$];
  longint advance_count;
  longint cycle_count;
  int checks;
  int headers;
  int errors;
  int max_errors;
  int hold_percent;
  int hold_burst;
  int hold_left;
  int model_notes;
  logic [7:0] valid_model;
  logic [7:0] epoch_model;

  function automatic void error(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle_count, message);
    if (errors >= max_errors) $fatal(1, "%0d parser mismatches", errors);
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (!rst_n) begin
      valid_model   <= '0;
      epoch_model   <= '0;
      advance_count <= 0;
    end else begin
      if (!pipe_hold && parser_valid_s7) begin
        if (expected.size() == 0) begin
          error("parser_valid_s7 without an accepted header");
        end else begin
          expect_t item;
          string   differences;
          item = expected.pop_front();
          headers++;
          checks++;
          differences = parse_compare(item.parse, parser_result_s7);
          if (differences != "") begin
            error($sformatf(
                  "%s handle %h: %s\n  frame_len %0d mac_error %0d data %s",
                  item.name,
                  item.sideband.handle,
                  differences,
                  item.stimulus.frame_len,
                  item.stimulus.mac_error,
                  window_hex(
                      item.stimulus
                  )
                  ));
          end
          checks++;
          if (item.sideband != parser_sideband_s7) begin
            error($sformatf(
                  "%s sideband %p, observed %p", item.name, item.sideband, parser_sideband_s7));
          end
          checks++;
          if (advance_count - item.advance != 8) begin
            error($sformatf(
                  "%s left S7 %0d advancing cycles after acceptance, expected 8",
                  item.name,
                  advance_count - item.advance
                  ));
          end
        end
      end

      // Stage occupancy
      checks++;
      if (parser_valid_stages != valid_model || parser_valid_s7 != valid_model[7]) begin
        error(
            $sformatf(
            "valid stages %b s7 %b, expected %b", parser_valid_stages, parser_valid_s7, valid_model
            ));
      end
      checks++;
      if ((parser_epoch_stages & valid_model) != (epoch_model & valid_model)) begin
        error($sformatf(
              "epoch stages %b, expected %b under valid %b",
              parser_epoch_stages,
              epoch_model,
              valid_model
              ));
      end
      if (hdr_accept && pipe_hold) $fatal(1, "testbench drove hdr_accept while pipe_hold");
      if (!pipe_hold) begin
        valid_model   <= {valid_model[6:0], hdr_accept};
        epoch_model   <= {epoch_model[6:0], hdr_accept & update_epoch};
        advance_count <= advance_count + 1;
      end
    end
  end

  function automatic string window_hex(input stimulus_t stimulus);
    string text;
    text = "";
    for (int i = 0; i < int'(HDR_BYTES) && i < stimulus.frame_len; i++) begin
      text = {text, $sformatf("%02h", stimulus.data[8*i+:8])};
    end
    return text;
  endfunction

  // DRIVER
  // The hold keeps its value for 1 to hold_burst cycles at a time.
  function automatic logic next_hold();
    if (hold_left == 0) begin
      hold_left = $urandom_range(1, hold_burst);
      pipe_hold = ($urandom_range(0, 99) < hold_percent);
    end
    hold_left--;
    return pipe_hold;
  endfunction

  function automatic cal_cfg_t random_cfg();
    cal_cfg_t value;
    value = '0;
    value.enable = 1'b1;
    value.vxlan_port = 16'(CASE_VXLAN_PORT);
    for (int p = 0; p < int'(NUM_PORTS); p++)
    value.port_cfg[p] = case_port_cfg($urandom_range(0, CONFIGS - 1));
    value.default_action = 16'($urandom);
    value.exception_action = 16'($urandom);
    value.frag_timeout = 16'($urandom);
    value.frag_prescale = 16'($urandom);
    return value;
  endfunction

  // Bytes past the frame length carry garbage, which the parser must not read.
  function automatic logic [HDR_WIDTH-1:0] fill_tail(input logic [HDR_WIDTH-1:0] data,
                                                     input int frame_len);
    logic [HDR_WIDTH-1:0] result;
    result = data;
    for (int i = 0; i < int'(HDR_BYTES); i++) begin
      if (i >= frame_len) result[8*i+:8] = 8'($urandom);
    end
    return result;
  endfunction

  // Inputs change only at the falling edge, so blocking assignments are safe here.
  task automatic idle_inputs();
    hdr_accept = 1'b0;
    for (int i = 0; i < int'(HDR_WIDTH / 32); i++) hdr_data[32*i+:32] = $urandom;
    hdr_handle = HANDLE_WIDTH'($urandom);
    hdr_frame_len = FRAME_LEN_WIDTH'($urandom);
    hdr_port = PORT_WIDTH'($urandom);
    hdr_mac_error = 1'($urandom);
  endtask

  // Offers one header and waits until it is accepted; pipe_hold is re-drawn every cycle.
  // The offer is a class method because Verilator copies a module task into every caller,
  // and with it the reference model parse, which made the test process a coroutine of about
  // 130,000 lines of C++.
  class cal_parser_offer;
    static task send(input stimulus_t stimulus, input cal_port_cfg_t port_cfg,
                     input bit [15:0] vxlan_port, input int expected_code = -1);
      expect_t item;
      logic [PORT_WIDTH-1:0] port;
      cal_cfg_t value;
      bit accepted;
      bit idle;

      port = PORT_WIDTH'($urandom);
      accepted = 1'b0;
      while (!accepted) begin
        @(negedge clk);
        pipe_hold = next_hold();
        hash_rss_bank = 1'($urandom);
        update_epoch = 1'($urandom);
        value = random_cfg();
        value.port_cfg[port] = port_cfg;
        value.vxlan_port = vxlan_port;
        cfg = value;
        idle = pipe_hold;
        if (!idle) idle = $urandom_range(0, 99) < 10;
        if (idle) begin
          idle_inputs();
          continue;
        end
        hdr_accept = 1'b1;
        hdr_data = fill_tail(stimulus.data, stimulus.frame_len);
        hdr_handle = HANDLE_WIDTH'($urandom);
        hdr_frame_len = FRAME_LEN_WIDTH'(stimulus.frame_len);
        hdr_port = port;
        hdr_mac_error = stimulus.mac_error;
        item.parse = cal_model_parse(stimulus.data, stimulus.frame_len, stimulus.mac_error, port,
                                     port_cfg, vxlan_port);
        if (expected_code >= 0) begin
          if (int'(item.parse.exception) != expected_code) begin
            model_notes++;
            $display("NOTE %s: model gives exception %0d, expected %0d", stimulus.name,
                     item.parse.exception, expected_code);
          end
          item.parse.exception = cal_exc_e'(expected_code);
        end
        item.sideband.handle = hdr_handle;
        item.sideband.port = port;
        item.sideband.rss_bank = hash_rss_bank;
        item.sideband.epoch = update_epoch;
        item.advance = advance_count;
        item.stimulus = stimulus;
        item.name = $sformatf(
            "%s profile %0d rss %b vxlan %0d port %0d",
            stimulus.name,
            port_cfg.profile,
            port_cfg.rss_set,
            vxlan_port,
            port
        );
        expected.push_back(item);
        accepted = 1'b1;
      end
      @(negedge clk);
      pipe_hold = next_hold();
      idle_inputs();
    endtask
  endclass

  task automatic send(input stimulus_t stimulus, input cal_port_cfg_t port_cfg,
                      input bit [15:0] vxlan_port, input int expected_code = -1);
    cal_parser_offer::send(stimulus, port_cfg, vxlan_port, expected_code);
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while (expected.size() != 0) begin
      @(negedge clk);
      pipe_hold = next_hold();
      if (++wait_cycles > 1000) $fatal(1, "%0d headers never left S7", expected.size());
    end
  endtask

  // DIRECTED EXCEPTION CASES
  // Frames are built byte by byte here, and the expected codes are worked out by hand from the
  // precedence rules, so that these cases do not lean on the reference model.
  typedef struct {
    stimulus_t stimulus;
    int        code;
  } directed_t;

  // One fragment layout of the key sweep
  typedef struct {
    int        tunnel;         // cal_tunnel_e value
    int        outer_tags;
    int        outer_options;  // -1 for an outer IPv4 header, else Hop-by-Hop Hdr Ext Len
    int        tags;           // tags in front of the fragment's IP header
    int        version;        // 4 or 6
    int        version_field;  // IPv4 version field as sent
    int        ihl;
    int        options;        // IPv6 Destination Options headers before the Fragment header
    bit        more;
    int        offset;
    int        ident;
  } sweep_t;

  // The frame builders are class methods, so that Verilator builds each of them once
  // instead of copying it into every call.
  class cal_parser_frames;
    static function void put_byte(ref logic [HDR_WIDTH-1:0] data, input int index, input int value);
      if (index < int'(HDR_BYTES)) data[8*index+:8] = 8'(value);
    endfunction

    static function void put_half(ref logic [HDR_WIDTH-1:0] data, input int index, input int value);
      put_byte(data, index, value >> 8);
      put_byte(data, index + 1, value);
    endfunction

    // Ethernet with the given tags, returns the L3 start
    static function int put_ethernet(ref logic [HDR_WIDTH-1:0] data, input int start,
                                     input int tags, input int ethertype);
      for (int i = 0; i < 12; i++) put_byte(data, start + i, 8'h10 + i);
      for (int tag = 0; tag < tags; tag++) begin
        put_half(data, start + 12 + 4 * tag, 16'h8100);
        put_half(data, start + 14 + 4 * tag, 16'h0064 + tag);
      end
      put_half(data, start + 12 + 4 * tags, ethertype);
      return start + 14 + 4 * tags;
    endfunction

    static function int put_ipv4(ref logic [HDR_WIDTH-1:0] data, input int start, input int version,
                                 input int total_length, input int protocol);
      put_byte(data, start, (version << 4) | 5);
      put_byte(data, start + 1, 0);
      put_half(data, start + 2, total_length);
      put_half(data, start + 4, 16'h1234);
      put_half(data, start + 6, 0);
      put_byte(data, start + 8, 64);
      put_byte(data, start + 9, protocol);
      put_half(data, start + 10, 0);
      for (int i = 12; i < 20; i++) put_byte(data, start + i, 8'hC0 + i);
      return start + 20;
    endfunction

    static function int put_ipv6(ref logic [HDR_WIDTH-1:0] data, input int start,
                                 input int payload_length, input int next_header);
      put_byte(data, start, 8'h60);
      for (int i = 1; i < 4; i++) put_byte(data, start + i, 0);
      put_half(data, start + 4, payload_length);
      put_byte(data, start + 6, next_header);
      put_byte(data, start + 7, 64);
      for (int i = 8; i < 40; i++) put_byte(data, start + i, 8'h20 + i);
      return start + 40;
    endfunction

    // Options header of (length + 1) * 8 bytes
    static function int put_options(ref logic [HDR_WIDTH-1:0] data, input int start,
                                    input int next_header, input int length);
      put_byte(data, start, next_header);
      put_byte(data, start + 1, length);
      for (int i = 2; i < (length + 1) * 8; i++) put_byte(data, start + i, (i == 2) ? 1 : 0);
      return start + (length + 1) * 8;
    endfunction

    // UDP and VxLAN headers, returns the inner Ethernet start
    static function int put_vxlan(ref logic [HDR_WIDTH-1:0] data, input int start);
      put_half(data, start, 16'hC000);
      put_half(data, start + 2, CASE_VXLAN_PORT);
      put_half(data, start + 4, 16'h0100);
      put_half(data, start + 6, 0);
      put_byte(data, start + 8, 8'h08);
      for (int i = 9; i < 16; i++) put_byte(data, start + i, (i == 12) ? 8'h42 : 0);
      return start + 16;
    endfunction

    // IPv4 header with the given version, IHL, flags and offset; options are NOPs
    static function int put_ipv4_fragment(ref logic [HDR_WIDTH-1:0] data, input int start,
                                          input int version, input int ihl,
                                          input int total_length, input int protocol,
                                          input int ident, input bit more, input int offset);
      int header_len;
      header_len = (ihl >= 5) ? 4 * ihl : 20;
      put_byte(data, start, (version << 4) | ihl);
      put_byte(data, start + 1, 0);
      put_half(data, start + 2, total_length);
      put_half(data, start + 4, ident);
      put_half(data, start + 6, (int'(more) << 13) | offset);
      put_byte(data, start + 8, 64);
      put_byte(data, start + 9, protocol);
      put_half(data, start + 10, 0);
      for (int i = 12; i < 20; i++) put_byte(data, start + i, 8'hA0 + i);
      for (int i = 20; i < header_len; i++) put_byte(data, start + i, 1);
      return start + header_len;
    endfunction

    static function int put_fragment_header(ref logic [HDR_WIDTH-1:0] data, input int start,
                                            input int next_header, input int ident,
                                            input bit more, input int offset);
      put_byte(data, start, next_header);
      put_byte(data, start + 1, 0);
      put_half(data, start + 2, (offset << 3) | int'(more));
      put_half(data, start + 4, ident >> 16);
      put_half(data, start + 6, ident);
      return start + 8;
    endfunction

    // GRE header of NVGRE, returns the inner Ethernet start
    static function int put_nvgre(ref logic [HDR_WIDTH-1:0] data, input int start);
      put_half(data, start, 16'h2000);
      put_half(data, start + 2, 16'h6558);
      put_half(data, start + 4, 16'h5A5A);
      put_half(data, start + 6, 16'h5A00);
      return start + 8;
    endfunction

    // Frame with one fragment, outer or behind a tunnel. Length fields before the fragment
    // match the frame length, and the fragment's own lengths describe a 24-byte payload.
    static function logic [HDR_WIDTH-1:0] fragment_sweep_frame(input sweep_t sweep,
                                                                input int frame_len,
                                                                output int fragment_start,
                                                                output int fragment_end);
      logic [HDR_WIDTH-1:0] data;
      int at;
      int outer_start;
      int payload_protocol;
      data = '0;
      payload_protocol = 17;

      // Outer chain down to the tunnel
      if (sweep.tunnel != TUNNEL_NONE) begin
        at = put_ethernet(data, 0, sweep.outer_tags, sweep.outer_options < 0 ? 16'h0800 : 16'h86DD);
        outer_start = at;
        if (sweep.outer_options < 0) begin
          at = put_ipv4(data, at, 4, frame_len - outer_start,
                        sweep.tunnel == TUNNEL_VXLAN ? 17 : 47);
        end else begin
          at = put_ipv6(data, at, frame_len - outer_start - 40, 0);
          at = put_options(data, at, sweep.tunnel == TUNNEL_VXLAN ? 17 : 47, sweep.outer_options);
        end
        at = (sweep.tunnel == TUNNEL_VXLAN) ? put_vxlan(data, at) : put_nvgre(data, at);
        at = put_ethernet(data, at, sweep.tags, sweep.version == 4 ? 16'h0800 : 16'h86DD);
      end else begin
        at = put_ethernet(data, 0, sweep.tags, sweep.version == 4 ? 16'h0800 : 16'h86DD);
      end

      // Fragment header chain
      fragment_start = at;
      if (sweep.version == 4) begin
        fragment_end = put_ipv4_fragment(data, at, sweep.version_field, sweep.ihl,
                                         ((sweep.ihl >= 5) ? 4 * sweep.ihl : 20) + 24,
                                         payload_protocol, sweep.ident, sweep.more, sweep.offset);
      end else begin
        at = put_ipv6(data, at, sweep.options * 8 + 8 + 24, sweep.options > 0 ? 60 : 44);
        for (int header = 0; header < sweep.options; header++) begin
          at = put_options(data, at, header == sweep.options - 1 ? 44 : 60, 0);
        end
        fragment_end = put_fragment_header(data, at, payload_protocol, sweep.ident, sweep.more,
                                           sweep.offset);
      end
      if (sweep.offset == 0) begin
        put_half(data, fragment_end, 16'h1F90);
        put_half(data, fragment_end + 2, 16'h0035);
      end
      return data;
    endfunction

    static function directed_t directed(input string name, input logic [HDR_WIDTH-1:0] data,
                                        input int frame_len, input bit mac_error, input int code);
      directed_t value;
      value.stimulus.data = data;
      value.stimulus.frame_len = frame_len;
      value.stimulus.mac_error = mac_error;
      value.stimulus.name = name;
      value.code = code;
      return value;
    endfunction

    // Outer IPv6 and VxLAN with an inner IP header at byte 128: a 40-byte Hop-by-Hop header
    // and one inner tag move it there.
    static function logic [HDR_WIDTH-1:0] inner_at_128(input int outer_payload,
                                                       input int inner_ethertype);
      logic [HDR_WIDTH-1:0] data;
      int at;
      data = '0;
      at   = put_ethernet(data, 0, 0, 16'h86DD);
      at   = put_ipv6(data, at, outer_payload, 0);
      at   = put_options(data, at, 17, 4);
      at   = put_vxlan(data, at);
      at   = put_ethernet(data, at, 1, inner_ethertype);
      if (at != 128) $fatal(1, "inner header at %0d", at);
      put_byte(data, 128, 8'h45);  // past the window, never seen
      return data;
    endfunction

    // Outer IPv6 and VxLAN with an inner IPv6 header at byte 88, so that its first
    // extension header starts at byte 128. Both payload lengths fit the frame unless the outer
    // one is made long.
    static function logic [HDR_WIDTH-1:0] options_at_128(input int frame_len,
                                                         input bit long_payload);
      logic [HDR_WIDTH-1:0] data;
      int at;
      data = '0;
      at   = put_ethernet(data, 0, 0, 16'h86DD);
      at   = put_ipv6(data, at, long_payload ? 1000 : frame_len - at - 40, 17);
      at   = put_vxlan(data, at);
      at   = put_ethernet(data, at, 1, 16'h86DD);
      at   = put_ipv6(data, at, frame_len - 128, 0);
      if (at != 128) $fatal(1, "inner options at %0d", at);
      return data;
    endfunction

    // Outer IPv6 and VxLAN with an inner IPv4 header at byte 124
    static function logic [HDR_WIDTH-1:0] inner_at_124(input int outer_payload,
                                                       input int inner_version);
      logic [HDR_WIDTH-1:0] data;
      int at;
      data = '0;
      at   = put_ethernet(data, 0, 0, 16'h86DD);
      at   = put_ipv6(data, at, outer_payload, 0);
      at   = put_options(data, at, 17, 4);
      at   = put_vxlan(data, at);
      at   = put_ethernet(data, at, 0, 16'h0800);
      if (at != 124) $fatal(1, "inner header at %0d", at);
      at = put_ipv4(data, at, inner_version, 60, 17);
      return data;
    endfunction

    static function void directed_cases(ref directed_t cases[$]);
      logic [HDR_WIDTH-1:0] data;
      int at;

      // 1 with 2: MAC error on a frame cut inside the outer IPv4 header
      data = '0;
      at   = put_ethernet(data, 0, 0, 16'h0800);
      at   = put_ipv4(data, at, 4, 46, 17);
      cases.push_back(directed("mac error and truncated", data, 30, 1'b1, EXC_MAC_ERROR));

      // 2 with 3: bad version in a cut outer IPv4 header
      data = '0;
      at   = put_ethernet(data, 0, 0, 16'h0800);
      at   = put_ipv4(data, at, 5, 46, 17);
      cases.push_back(directed("bad version in a cut header", data, 30, 1'b0, EXC_TRUNCATED));

      // 2 with 3: long outer payload length, inner IPv4 at 128 cut by the frame
      cases.push_back(directed(
                      "long payload, inner IPv4 at 128 cut",
                      inner_at_128(
                          1000, 16'h0800
                      ),
                      140,
                      1'b0,
                      EXC_TRUNCATED
                      ));
      cases.push_back(directed(
                      "long payload, inner IPv6 at 128 cut",
                      inner_at_128(
                          1000, 16'h86DD
                      ),
                      160,
                      1'b0,
                      EXC_TRUNCATED
                      ));

      // 2 with 4: inner IPv4 at 128 cut by both limits
      cases.push_back(
          directed(
          "inner IPv4 at 128 cut by both", inner_at_128(86, 16'h0800), 140, 1'b0, EXC_TRUNCATED));

      // 4 alone: inner IPv4 at 128 inside the frame
      cases.push_back(
          directed("inner IPv4 at 128 beyond", inner_at_128(94, 16'h0800), 148, 1'b0, EXC_L4_BEYOND
          ));

      // 3 with 4: long outer payload length, inner IPv4 at 128 cut by the window alone
      cases.push_back(directed(
                      "long payload, inner IPv4 at 128 beyond",
                      inner_at_128(
                          1000, 16'h0800
                      ),
                      148,
                      1'b0,
                      EXC_BAD_IP
                      ));

      // 3 with 4: bad inner version at byte 124, header past the window
      cases.push_back(
          directed("inner bad version at 124 beyond", inner_at_124(150, 5), 204, 1'b0, EXC_BAD_IP));

      // 2 with 3: the same header cut by the frame
      cases.push_back(
          directed("inner bad version at 124 cut", inner_at_124(80, 5), 134, 1'b0, EXC_TRUNCATED));

      // 2 with 4: inner options header at 128, cut by the frame below its 8-byte minimum
      cases.push_back(directed(
                      "options at 128 cut", options_at_128(132, 1'b0), 132, 1'b0, EXC_TRUNCATED));
      cases.push_back(
          directed("options at 128 cut at 135", options_at_128(135, 1'b0), 135, 1'b0, EXC_TRUNCATED
          ));
      cases.push_back(
          directed("options at 128 beyond", options_at_128(136, 1'b0), 136, 1'b0, EXC_L4_BEYOND));

      // 2 with 3: long outer payload length and the options header at 128 cut
      cases.push_back(
          directed(
          "long payload, options at 128 cut", options_at_128(133, 1'b1), 133, 1'b0, EXC_TRUNCATED));

      // 3 with 4: long outer payload length and the options header at 128 beyond
      cases.push_back(
          directed(
          "long payload, options at 128 beyond", options_at_128(136, 1'b1), 136, 1'b0, EXC_BAD_IP));

      // 2 with 5: third VLAN tag in an L2 header cut by the frame
      data = '0;
      at   = put_ethernet(data, 0, 2, 16'h8100);
      cases.push_back(directed("third tag in a cut header", data, 21, 1'b0, EXC_TRUNCATED));
      cases.push_back(directed("third tag", data, 64, 1'b0, EXC_UNSUPPORTED));

      // 3 with 5: long payload length and a fifth options header in the same chain
      data = '0;
      at   = put_ethernet(data, 0, 0, 16'h86DD);
      at   = put_ipv6(data, at, 1000, 60);
      for (int header = 0; header < 4; header++) at = put_options(data, at, 60, 0);
      cases.push_back(directed("long payload, fifth options header", data, 120, 1'b0, EXC_BAD_IP));

      // 3 with 5: long outer total length and a third inner tag
      data = '0;
      at   = put_ethernet(data, 0, 0, 16'h0800);
      at   = put_ipv4(data, at, 4, 1000, 17);
      at   = put_vxlan(data, at);
      at   = put_ethernet(data, at, 2, 16'h8100);
      cases.push_back(directed("long total length, third inner tag", data, 100, 1'b0, EXC_BAD_IP));
    endfunction
  endclass

  // MUTANTS
  function automatic stimulus_t mutate(input case_frame_t frame);
    stimulus_t stimulus;
    int flips;
    int index;
    stimulus.data = frame.data;
    stimulus.frame_len = frame.frame_len;
    stimulus.mac_error = ($urandom_range(0, 19) == 0);
    case ($urandom_range(
        0, 4
    ))
      0: stimulus.frame_len = $urandom_range(0, frame.frame_len);
      1: stimulus.frame_len = $urandom_range(0, 200);
      2: stimulus.frame_len = $urandom_range(129, 2 ** FRAME_LEN_WIDTH - 1);
      default: ;
    endcase
    flips = $urandom_range(0, 3);
    for (int k = 0; k < flips; k++) begin
      index = $urandom_range(12, 100);
      case ($urandom_range(
          0, 2
      ))
        0: stimulus.data[8*index+:8] = 8'($urandom);
        1: stimulus.data[8*index+:8] = stimulus.data[8*index+:8] ^ (8'd1 << $urandom_range(0, 7));
        default: stimulus.data[8*index+:4] = 4'($urandom);
      endcase
    end
    stimulus.name =
        $sformatf("line %0d %s mutant len %0d", frame.line, frame.category, stimulus.frame_len);
    return stimulus;
  endfunction

  // FRAGMENT KEY SWEEP
  // Every frame length through the fragment's fixed header, options and Fragment header, at the
  // outer level and behind both tunnels with the inner header moved across byte 128.
  int sweep_coded_firsts;
  int sweep_cut_fragments;

  task automatic sweep_send(input sweep_t sweep, input bit inner);
    stimulus_t stimulus;
    cal_port_cfg_t port_cfg;
    cal_parse_t parse;
    int fragment_start;
    int fragment_end;
    int lengths[$];
    void'(cal_parser_frames::fragment_sweep_frame(sweep, 0, fragment_start, fragment_end));
    for (int frame_len = fragment_start - 1; frame_len <= fragment_end + 6; frame_len++) begin
      lengths.push_back(frame_len);
    end
    lengths.push_back(200);
    foreach (lengths[index]) begin
      stimulus.data = cal_parser_frames::fragment_sweep_frame(sweep, lengths[index],
                                                              fragment_start, fragment_end);
      stimulus.frame_len = lengths[index];
      stimulus.mac_error = 1'b0;
      stimulus.name = $sformatf(
          "sweep tunnel %0d outer %0d/%0d tags %0d v%0d field %0d ihl %0d options %0d mf %0d offset %0d at %0d len %0d",
          sweep.tunnel, sweep.outer_tags, sweep.outer_options, sweep.tags, sweep.version,
          sweep.version_field, sweep.ihl, sweep.options, sweep.more, sweep.offset,
          fragment_start, lengths[index]);
      port_cfg = case_port_cfg($urandom_range(0, CONFIGS - 1));
      if (inner) port_cfg.profile = PROFILE_INNER;
      parse = cal_model_parse(stimulus.data, stimulus.frame_len, 1'b0, '0, port_cfg,
                              16'(CASE_VXLAN_PORT));
      if (parse.frag.is_fragment && parse.frag.is_first && parse.exception != EXC_NONE) begin
        sweep_coded_firsts++;
      end
      if (!parse.frag.is_fragment && parse.exception != EXC_NONE &&
          (sweep.version == 6 || sweep.more || sweep.offset != 0)) begin
        sweep_cut_fragments++;
      end
      send(stimulus, port_cfg, 16'(CASE_VXLAN_PORT));
      if (inner) begin
        port_cfg = case_port_cfg($urandom_range(0, CONFIGS - 1));
        send(stimulus, port_cfg, 16'(CASE_VXLAN_PORT));
      end
    end
  endtask

  task automatic fragment_sweep();
    sweep_t sweep;
    int ipv4_fields[6][2] = '{'{4, 5}, '{4, 6}, '{4, 15}, '{5, 6}, '{4, 3}, '{6, 5}};
    int pieces[3][2] = '{'{1, 0}, '{0, 0}, '{1, 9}};
    sweep_coded_firsts  = 0;
    sweep_cut_fragments = 0;

    // Outer IPv4 and IPv6
    sweep.tunnel = TUNNEL_NONE;
    sweep.outer_tags = 0;
    sweep.outer_options = -1;
    for (int tags = 0; tags <= 2; tags++) begin
      for (int piece = 0; piece < 3; piece++) begin
        sweep.tags = tags;
        sweep.more = pieces[piece][0];
        sweep.offset = pieces[piece][1];
        sweep.ident = int'($urandom);
        sweep.version = 4;
        sweep.options = 0;
        foreach (ipv4_fields[field]) begin
          sweep.version_field = ipv4_fields[field][0];
          sweep.ihl = ipv4_fields[field][1];
          sweep_send(sweep, 1'b0);
        end
        sweep.version = 6;
        sweep.version_field = 6;
        sweep.ihl = 0;
        for (int options = 0; options <= 2; options++) begin
          sweep.options = options;
          sweep_send(sweep, 1'b0);
        end
      end
    end

    // Inner IPv4 and IPv6 behind VxLAN and NVGRE, from byte 92 to past byte 128
    for (int tunnel = TUNNEL_VXLAN; tunnel <= TUNNEL_NVGRE; tunnel++) begin
      for (int outer_options = -1; outer_options <= 5; outer_options++) begin
        for (int tags = 0; tags <= 2; tags++) begin
          sweep.tunnel = tunnel;
          sweep.outer_options = outer_options;
          sweep.outer_tags = $urandom_range(0, 2);
          sweep.tags = tags;
          sweep.ident = int'($urandom);
          for (int piece = 0; piece < 3; piece += 2) begin
            sweep.more = pieces[piece][0];
            sweep.offset = pieces[piece][1];
            sweep.version = 4;
            sweep.options = 0;
            for (int field = 0; field < 5; field++) begin
              if (field == 2) continue;
              sweep.version_field = ipv4_fields[field][0];
              sweep.ihl = ipv4_fields[field][1];
              sweep_send(sweep, 1'b1);
            end
            sweep.version = 6;
            sweep.version_field = 6;
            sweep.ihl = 0;
            sweep.options = $urandom_range(0, 1);
            sweep_send(sweep, 1'b1);
          end
        end
      end
    end
    drain();

    checks++;
    if (sweep_coded_firsts == 0 || sweep_cut_fragments == 0) begin
      error($sformatf("sweep covers %0d coded first fragments and %0d cut ones",
                      sweep_coded_firsts, sweep_cut_fragments));
    end
    $display("MEASURE parser_sweep_coded_firsts %0d", sweep_coded_firsts);
    $display("MEASURE parser_sweep_cut_fragments %0d", sweep_cut_fragments);
  endtask

  // TEST
  initial begin
    string path;
    case_frame_t frames[$];
    stimulus_t stimulus;
    int mutants;
    int config_order[$];
    bit [15:0] vxlan_port;
    int pick;
    directed_t directed_list[$];
    cal_port_cfg_t port_cfg;

    if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/parser_frames.txt";
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 30;
    if (!$value$plusargs("hold_burst=%d", hold_burst)) hold_burst = 1;
    hold_left   = 0;
    model_notes = 0;
    if (!$value$plusargs("mutants=%d", mutants)) mutants = 40;
    case_load(path, frames);
    checks = 0;
    headers = 0;
    errors = 0;
    cycle_count = 0;

    rst_n = 1'b0;
    pipe_hold = 1'b0;
    hash_rss_bank = 1'b0;
    update_epoch = 1'b0;
    cfg = random_cfg();
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if ($test$plusargs("frag_sweep")) begin
      fragment_sweep();
      if (errors != 0) $fatal(1, "%0d parser mismatches", errors);
      $display("MEASURE parser_headers %0d", headers);
      $display("RESULT PASS checks=%0d", checks);
      $finish;
    end

    // Every case frame under every profile and RSS set
    foreach (frames[f]) begin
      stimulus.data = frames[f].data;
      stimulus.frame_len = frames[f].frame_len;
      stimulus.mac_error = frames[f].mac_error;
      stimulus.name = $sformatf("line %0d %s", frames[f].line, frames[f].category);
      config_order.delete();
      for (int n = 0; n < int'(CONFIGS); n++) config_order.push_back(n);
      config_order.shuffle();
      for (int n = 0; n < int'(CONFIGS); n++) begin
        pick = $urandom_range(0, 9);
        if (pick < 8) vxlan_port = 16'(CASE_VXLAN_PORT);
        else if (pick == 8) vxlan_port = 16'($urandom);
        else vxlan_port = frames[f].outer.dst_port;
        send(stimulus, case_port_cfg(config_order[n]), vxlan_port);
      end
    end
    drain();

    // Reset with headers in flight
    repeat (6) send(stimulus, case_port_cfg($urandom_range(0, CONFIGS - 1)), 16'(CASE_VXLAN_PORT));
    rst_n = 1'b0;
    expected.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    checks++;
    if (parser_valid_stages != 8'd0)
      error($sformatf("valid stages %b after reset", parser_valid_stages));

    // Directed precedence cases on a port that parses the inner headers
    cal_parser_frames::directed_cases(directed_list);
    foreach (directed_list[c]) begin
      port_cfg = case_port_cfg($urandom_range(0, CONFIGS - 1));
      port_cfg.profile = PROFILE_INNER;
      send(directed_list[c].stimulus, port_cfg, 16'(CASE_VXLAN_PORT), directed_list[c].code);
    end
    drain();

    // Mutants of every frame: cut lengths, flipped bytes, MAC errors
    foreach (frames[f]) begin
      for (int m = 0; m < mutants; m++) begin
        stimulus = mutate(frames[f]);
        pick = $urandom_range(0, 9);
        if (pick < 7) vxlan_port = 16'(CASE_VXLAN_PORT);
        else vxlan_port = frames[f].outer.dst_port;
        send(stimulus, case_port_cfg($urandom_range(0, CONFIGS - 1)), vxlan_port);
      end
    end
    drain();

    if (errors != 0) $fatal(1, "%0d parser mismatches", errors);
    $display("MEASURE parser_headers %0d", headers);
    $display("MEASURE parser_directed_model_notes %0d", model_notes);
    $display("RESULT PASS checks=%0d", checks);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
