// Header parser of the reference model, included inside the model package.

// PARSE STATE
typedef struct {
  bit         present;      // an IP header was read at this level
  bit [1:0]   l3_type;      // cal_l3_e value
  bit [127:0] src_addr;
  bit [127:0] dst_addr;
  bit [7:0]   protocol;
  bit         has_l4;       // not a non-first fragment
  bit         has_ports;
  bit [15:0]  src_port;
  bit [15:0]  dst_port;
  bit         fragment;
  bit         first;
  bit         more;
  bit [12:0]  offset;       // 8-byte units
  bit [15:0]  payload_len;
  bit [31:0]  ident;
  bit [7:0]   version;      // IP version of a marked fragment
  int         vlans;
  int         l4_start;
} parse_level_t;

typedef struct {
  bit [15:0]    conditions;  // one bit per exception code
  bit           stop;        // the walk ended early
  bit [1:0]     tunnel;      // cal_tunnel_e value
  bit [23:0]    vni;
  parse_level_t outer;
  parse_level_t inner;
} parse_walk_t;

// BYTE ACCESS
function automatic bit [7:0] parse_byte(input logic [HDR_WIDTH-1:0] data, input int index);
  if (index < 0 || index >= int'(HDR_BYTES)) return 8'h00;
  return data[8*index+:8];
endfunction

function automatic bit [15:0] parse_word16(input logic [HDR_WIDTH-1:0] data, input int index);
  return {parse_byte(data, index), parse_byte(data, index + 1)};
endfunction

function automatic bit [31:0] parse_word32(input logic [HDR_WIDTH-1:0] data, input int index);
  return {parse_word16(data, index), parse_word16(data, index + 2)};
endfunction

function automatic bit [127:0] parse_addr16(input logic [HDR_WIDTH-1:0] data, input int index);
  bit [127:0] value;
  for (int i = 0; i < 16; i++) value = {value[119:0], parse_byte(data, index + i)};
  return value;
endfunction

// Records TRUNCATED or L4_BEYOND when bytes start .. start+count-1 cannot be read.
function automatic bit parse_need(inout parse_walk_t walk, input int frame_len, input int start,
                                  input int count);
  int last;
  last = start + count - 1;
  if (last >= frame_len) begin
    walk.conditions[EXC_TRUNCATED] = 1'b1;
    walk.stop = 1'b1;
    return 1'b0;
  end
  if (last >= int'(HDR_BYTES)) begin
    walk.conditions[EXC_L4_BEYOND] = 1'b1;
    walk.stop = 1'b1;
    return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void parse_fail(inout parse_walk_t walk, input cal_exc_e code);
  walk.conditions[code] = 1'b1;
  walk.stop = 1'b1;
endfunction

// A field check counts only when every byte it reads lies inside the window.
function automatic bit parse_visible(input int start, input int count);
  return start + count <= int'(HDR_BYTES);
endfunction

// IPV4
function automatic void parse_ipv4(input logic [HDR_WIDTH-1:0] data, input int frame_len,
                                   input int start, inout parse_walk_t walk,
                                   inout parse_level_t level);
  bit [3:0] version;
  bit [3:0] ihl;
  int header_len;
  int total_len;

  // A header whose IHL lies past the window is taken at 20 bytes and gets no field check.
  // The field checks count even when the header is cut, and the lowest code wins.
  if (!parse_visible(start, 1)) begin
    void'(parse_need(walk, frame_len, start, 20));
    return;
  end
  version = parse_byte(data, start) [7:4];
  ihl = parse_byte(data, start) [3:0];
  header_len = (ihl >= 5) ? int'(ihl) * 4 : 20;
  total_len = int'(parse_word16(data, start + 2));

  // Fragment fields come from the fixed 20 bytes alone, so a bad version or IHL and cut
  // options still leave the fragment marked.
  if (start + 20 <= frame_len && parse_visible(start, 20)) begin
    level.more = parse_byte(data, start + 6) [5];
    level.offset = parse_word16(data, start + 6) [12:0];
    level.fragment = level.more || (level.offset != 0);
    level.first = (level.offset == 0);
    level.ident = {16'd0, parse_word16(data, start + 4)};
    level.payload_len = 16'(total_len - int'(ihl) * 4);
    level.version = 8'd4;
    level.src_addr = {96'd0, parse_word32(data, start + 12)};
    level.dst_addr = {96'd0, parse_word32(data, start + 16)};
    level.protocol = parse_byte(data, start + 9);
  end

  // Header checks
  if (version != 4 || ihl < 5) parse_fail(walk, EXC_BAD_IP);
  if (parse_visible(start + 2, 2)) begin
    if (total_len < header_len) walk.conditions[EXC_BAD_IP] = 1'b1;
    if (start + total_len > frame_len) walk.conditions[EXC_BAD_IP] = 1'b1;
  end
  if (!parse_need(walk, frame_len, start, header_len) || walk.stop) return;

  level.present = 1'b1;
  level.l3_type = L3_IPV4;
  level.has_l4 = !(level.fragment && !level.first);
  level.l4_start = start + header_len;
endfunction

// IPV6
function automatic void parse_ipv6(input logic [HDR_WIDTH-1:0] data, input int frame_len,
                                   input int start, inout parse_walk_t walk,
                                   inout parse_level_t level);
  int payload_len;
  int position;
  int options;
  int ext_len;
  bit [7:0] next_header;

  payload_len = int'(parse_word16(data, start + 4));
  if (parse_visible(start, 1) && parse_byte(data, start) [7:4] != 4'd6) begin
    parse_fail(walk, EXC_BAD_IP);
  end
  if (parse_visible(start + 4, 2) && start + 40 + payload_len > frame_len) begin
    walk.conditions[EXC_BAD_IP] = 1'b1;
  end
  if (!parse_need(walk, frame_len, start, 40) || walk.stop) return;

  level.present = 1'b1;
  level.l3_type = L3_IPV6;
  level.src_addr = parse_addr16(data, start + 8);
  level.dst_addr = parse_addr16(data, start + 24);

  // Extension chain
  next_header = parse_byte(data, start + 6);
  position = start + 40;
  options = 0;
  forever begin
    if (next_header == 8'd0 || next_header == 8'd43 || next_header == 8'd60) begin
      if (options == 4) begin
        parse_fail(walk, EXC_UNSUPPORTED);
        return;
      end
      // Hdr Ext Len past the window leaves the header at its minimum of 8 bytes
      ext_len = 8;
      if (parse_visible(position + 1, 1)) ext_len = (int'(parse_byte(data, position + 1)) + 1) * 8;
      if (!parse_need(walk, frame_len, position, ext_len)) return;
      next_header = parse_byte(data, position);
      position += ext_len;
      options++;
    end else if (next_header == 8'd44) begin
      if (level.fragment) begin
        parse_fail(walk, EXC_UNSUPPORTED);
        return;
      end
      if (!parse_need(walk, frame_len, position, 8)) return;
      level.fragment = 1'b1;
      level.version = 8'd6;
      level.offset = parse_word16(data, position + 2) [15:3];
      level.more = parse_byte(data, position + 3) [0];
      level.ident = parse_word32(data, position + 4);
      level.first = (level.offset == 0);
      next_header = parse_byte(data, position);
      position += 8;
      level.payload_len = 16'(payload_len - (position - (start + 40)));
      if (!level.first) break;
    end else begin
      break;
    end
  end

  level.protocol = next_header;
  level.has_l4   = !(level.fragment && !level.first);
  level.l4_start = position;
endfunction

// ONE LEVEL: L2, L3 AND PORTS
function automatic void parse_level(input logic [HDR_WIDTH-1:0] data, input int frame_len,
                                    input int start, inout parse_walk_t walk,
                                    inout parse_level_t level);
  int type_at;
  bit [15:0] ether_type;

  if (!parse_need(walk, frame_len, start, 14)) return;
  type_at = start + 12;
  ether_type = parse_word16(data, type_at);
  while (ether_type == 16'h8100 || ether_type == 16'h88A8) begin
    if (level.vlans == 2) begin
      parse_fail(walk, EXC_UNSUPPORTED);
      return;
    end
    if (!parse_need(walk, frame_len, type_at + 2, 4)) return;
    type_at += 4;
    level.vlans++;
    ether_type = parse_word16(data, type_at);
  end

  if (ether_type == 16'h0800) parse_ipv4(data, frame_len, type_at + 2, walk, level);
  else if (ether_type == 16'h86DD) parse_ipv6(data, frame_len, type_at + 2, walk, level);
  if (walk.stop || !level.present || !level.has_l4) return;

  if (level.protocol == 8'd6 || level.protocol == 8'd17) begin
    if (!parse_need(walk, frame_len, level.l4_start, 4)) return;
    level.has_ports = 1'b1;
    level.src_port  = parse_word16(data, level.l4_start);
    level.dst_port  = parse_word16(data, level.l4_start + 2);
  end
endfunction

// Walks the outer headers, the tunnel and, when asked, the inner headers.
function automatic parse_walk_t parse_walk(input logic [HDR_WIDTH-1:0] data, input int frame_len,
                                           input bit inner_used, input bit [15:0] vxlan_port);
  parse_walk_t walk;
  parse_level_t level;
  int inner_start;
  int gre;
  bit [7:0] gre_flags;
  bit [7:0] gre_version;

  walk = '{default: '0};
  walk.outer = '{default: '0};
  walk.inner = '{default: '0};
  // Levels are built in locals because walk is also passed by copy
  level = '{default: '0};
  parse_level(data, frame_len, 0, walk, level);
  walk.outer = level;
  if (walk.stop || !walk.outer.present || !walk.outer.has_l4) return walk;

  // Tunnel recognition
  inner_start = -1;
  if (walk.outer.protocol == 8'd17 && walk.outer.dst_port == vxlan_port) begin
    walk.tunnel = TUNNEL_VXLAN;
    if (!inner_used) return walk;
    if (!parse_need(walk, frame_len, walk.outer.l4_start, 16)) return walk;
    walk.vni = {
      parse_word16(data, walk.outer.l4_start + 12), parse_byte(data, walk.outer.l4_start + 14)
    };
    inner_start = walk.outer.l4_start + 16;
  end else if (walk.outer.protocol == 8'd47) begin
    gre = walk.outer.l4_start;
    if (!parse_need(walk, frame_len, gre, 4)) return walk;
    gre_flags   = parse_byte(data, gre);
    gre_version = parse_byte(data, gre + 1);
    if (gre_flags[7] || !gre_flags[5] || gre_flags[4] || gre_version[2:0] != 3'd0 || parse_word16(
            data, gre + 2
        ) != 16'h6558) begin
      return walk;
    end
    walk.tunnel = TUNNEL_NVGRE;
    if (!inner_used) return walk;
    if (!parse_need(walk, frame_len, gre, 8)) return walk;
    walk.vni = {parse_word16(data, gre + 4), parse_byte(data, gre + 6)};
    inner_start = gre + 8;
  end

  if (inner_start >= 0) begin
    level = '{default: '0};
    parse_level(data, frame_len, inner_start, walk, level);
    walk.inner = level;
  end
  return walk;
endfunction

function automatic cal_exc_e parse_exception(input parse_walk_t walk, input bit mac_error);
  if (mac_error) return EXC_MAC_ERROR;
  for (int code = int'(EXC_TRUNCATED); code <= int'(EXC_UNSUPPORTED); code++) begin
    if (walk.conditions[code]) return cal_exc_e'(code);
  end
  return EXC_NONE;
endfunction

// KEY, RSS INPUT AND FRAGMENT INFORMATION
function automatic cal_parse_t cal_model_parse(
    input logic [HDR_WIDTH-1:0] data, input int frame_len, input bit mac_error,
    input logic [PORT_WIDTH-1:0] port, input cal_port_cfg_t port_cfg, input bit [15:0] vxlan_port);
  cal_parse_t result;
  cal_profile_e profile;
  cal_rss_set_t rss_set;
  parse_walk_t walk;
  parse_level_t key_level;
  parse_level_t rss_level;
  parse_level_t frag_level;
  bit tunnel;
  bit fragment;
  bit four_tuple;

  profile = port_cfg.profile;
  rss_set = port_cfg.rss_set;
  walk = parse_walk(data, frame_len, (profile == PROFILE_INNER) || rss_set.inner, vxlan_port);
  tunnel = (walk.tunnel != TUNNEL_NONE);
  result = '0;
  result.exception = parse_exception(walk, mac_error);

  // Key
  result.key.meta.port = port;
  result.key.meta.profile = profile;
  result.key.meta.tunnel_type = cal_tunnel_e'(walk.tunnel);
  key_level = (profile == PROFILE_INNER && tunnel) ? walk.inner : walk.outer;
  result.key.meta.l3_type = cal_l3_e'(key_level.l3_type);
  if (key_level.present) begin
    result.key.src_addr = key_level.src_addr;
    result.key.dst_addr = key_level.dst_addr;
    if (profile == PROFILE_OUTER || profile == PROFILE_INNER) begin
      result.key.protocol = key_level.protocol;
      if (key_level.has_ports) begin
        result.key.src_port = key_level.src_port;
        result.key.dst_port = key_level.dst_port;
      end
    end
  end
  if (profile == PROFILE_INNER && tunnel) result.key.vni = walk.vni;

  // RSS input
  rss_level = (rss_set.inner && tunnel) ? walk.inner : walk.outer;
  fragment  = walk.outer.fragment || (rss_set.inner && tunnel && walk.inner.fragment);
  if (rss_level.present &&
      ((rss_level.l3_type == L3_IPV4 && rss_set.ipv4) ||
       (rss_level.l3_type == L3_IPV6 && rss_set.ipv6))) begin
    four_tuple = !fragment && rss_level.has_ports &&
        ((rss_level.protocol == 8'd6 && rss_set.tcp_4tuple) ||
         (rss_level.protocol == 8'd17 && rss_set.udp_4tuple));
    result.rss.src_addr = rss_level.src_addr;
    result.rss.dst_addr = rss_level.dst_addr;
    if (four_tuple) begin
      result.rss.src_port = rss_level.src_port;
      result.rss.dst_port = rss_level.dst_port;
    end
    if (rss_level.l3_type == L3_IPV4) result.rss.kind = four_tuple ? RSS_V4_4 : RSS_V4_2;
    else result.rss.kind = four_tuple ? RSS_V6_4 : RSS_V6_2;
  end

  // Fragment information
  frag_level = '{default: '0};
  if (walk.outer.fragment) begin
    frag_level = walk.outer;
  end else if (profile == PROFILE_INNER && tunnel && walk.inner.fragment) begin
    frag_level = walk.inner;
    result.frag.vni = walk.vni;
  end
  if (frag_level.fragment) begin
    result.frag.is_fragment = 1'b1;
    result.frag.is_first = frag_level.first;
    result.frag.more_fragments = frag_level.more;
    result.frag.offset = frag_level.offset;
    result.frag.payload_len = frag_level.payload_len;
    result.frag.series.src_addr = frag_level.src_addr;
    result.frag.series.dst_addr = frag_level.dst_addr;
    result.frag.series.id = frag_level.ident;
    result.frag.series.version = frag_level.version;
    if (frag_level.version == 8'd4) result.frag.series.protocol = frag_level.protocol;
  end
  return result;
endfunction

// A first fragment with a parser code other than MAC_ERROR still enters its series, so its
// marking and record are compared. Other fragments with a code leave the table untouched.
function automatic string parse_compare_coded_first(input cal_parse_t expected,
                                                    input cal_parse_t observed);
  bit expected_first;
  bit observed_first;
  if (expected.exception == EXC_MAC_ERROR) return "";
  expected_first = expected.frag.is_fragment && expected.frag.is_first;
  observed_first = observed.frag.is_fragment && observed.frag.is_first;
  if (expected_first != observed_first) begin
    return $sformatf("coded first fragment %0d, observed %0d (fragment %h, observed %h)",
                     expected_first, observed_first, expected.frag, observed.frag);
  end
  if (expected_first && expected.frag != observed.frag) begin
    return $sformatf("coded first fragment %h, observed %h", expected.frag, observed.frag);
  end
  return "";
endfunction

// Compares two parser outputs on the fields that the specification defines.
function automatic string parse_compare(input cal_parse_t expected, input cal_parse_t observed);
  string differences;
  differences = "";
  if (expected.exception != observed.exception) begin
    return $sformatf("exception %0d, observed %0d", expected.exception, observed.exception);
  end
  if (expected.exception != EXC_NONE) return parse_compare_coded_first(expected, observed);
  if (expected.key != observed.key) begin
    differences = {differences, $sformatf("key %h, observed %h ", expected.key, observed.key)};
  end
  if (expected.rss.kind != observed.rss.kind) begin
    differences = {
      differences, $sformatf("rss kind %0d, observed %0d ", expected.rss.kind, observed.rss.kind)
    };
  end else if (expected.rss.kind != RSS_NONE) begin
    if (expected.rss.src_addr != observed.rss.src_addr ||
        expected.rss.dst_addr != observed.rss.dst_addr) begin
      differences = {
        differences,
        $sformatf(
            "rss addresses %h %h, observed %h %h ",
            expected.rss.src_addr,
            expected.rss.dst_addr,
            observed.rss.src_addr,
            observed.rss.dst_addr
        )
      };
    end
    if ((expected.rss.kind == RSS_V4_4 || expected.rss.kind == RSS_V6_4) &&
        (expected.rss.src_port != observed.rss.src_port ||
         expected.rss.dst_port != observed.rss.dst_port)) begin
      differences = {
        differences,
        $sformatf(
            "rss ports %h %h, observed %h %h ",
            expected.rss.src_port,
            expected.rss.dst_port,
            observed.rss.src_port,
            observed.rss.dst_port
        )
      };
    end
  end
  if (expected.frag.is_fragment != observed.frag.is_fragment) begin
    differences = {
      differences,
      $sformatf(
          "is_fragment %0d, observed %0d ", expected.frag.is_fragment, observed.frag.is_fragment
      )
    };
  end else if (expected.frag.is_fragment && expected.frag != observed.frag) begin
    differences = {
      differences, $sformatf("fragment %h, observed %h ", expected.frag, observed.frag)
    };
  end
  return differences;
endfunction
