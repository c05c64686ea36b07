// Frame builders for the testbench.
package cal_frame_pkg;
  import cal_pkg::*;

  localparam int unsigned CAL_FRAME_MIN_LEN = 60;  // 64-byte frame without FCS

  typedef byte unsigned cal_bytes_t[$];

  typedef enum int {
    FRAME_L3_NONE = 0,
    FRAME_L3_IPV4 = 4,
    FRAME_L3_IPV6 = 6
  } cal_frame_l3_e;

  // One Ethernet, IP and L4 level of a frame
  typedef struct {
    int            tags;               // VLAN tags, up to three
    logic [15:0]   ethertype;          // used when l3 is FRAME_L3_NONE
    cal_frame_l3_e l3;
    logic [127:0]  src_addr;
    logic [127:0]  dst_addr;
    logic [7:0]    protocol;
    logic [15:0]   src_port;
    logic [15:0]   dst_port;
    int            ipv4_option_words;
    int            ipv6_extensions;    // Hop-by-Hop, Routing, Destination Options in turn
    int            ipv6_ext_len;       // length field of each extension header
    bit            fragment;
    bit            more_fragments;
    int            fragment_offset;    // 8-byte units
    logic [31:0]   fragment_id;
  } cal_frame_level_t;

  typedef struct {
    cal_frame_level_t outer;
    cal_tunnel_e      tunnel;
    logic [23:0]      vni;
    cal_frame_level_t inner;
    int               frame_len;   // at least the headers, padded to CAL_FRAME_MIN_LEN
    logic [15:0]      vxlan_port;
  } cal_frame_t;

  // Functions carry no_inline_task because Verilator otherwise copies every call into its
  // caller, and the testbench then takes many minutes to compile.
  function automatic void put16(ref cal_bytes_t bytes, input logic [15:0] value);
    /* verilator no_inline_task */
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref cal_bytes_t bytes, input logic [31:0] value);
    /* verilator no_inline_task */
    put16(bytes, value[31:16]);
    put16(bytes, value[15:0]);
  endfunction

  function automatic void set16(ref cal_bytes_t bytes, input int offset, input logic [15:0] value);
    /* verilator no_inline_task */
    bytes[offset]   = value[15:8];
    bytes[offset+1] = value[7:0];
  endfunction

  function automatic cal_frame_level_t default_level();
    /* verilator no_inline_task */
    cal_frame_level_t level;
    level.tags = 0;
    level.ethertype = 16'h0800;
    level.l3 = FRAME_L3_IPV4;
    level.src_addr = '0;
    level.dst_addr = '0;
    level.protocol = 8'd17;
    level.src_port = '0;
    level.dst_port = '0;
    level.ipv4_option_words = 0;
    level.ipv6_extensions = 0;
    level.ipv6_ext_len = 0;
    level.fragment = 1'b0;
    level.more_fragments = 1'b0;
    level.fragment_offset = 0;
    level.fragment_id = '0;
    return level;
  endfunction

  function automatic cal_frame_t default_frame();
    /* verilator no_inline_task */
    cal_frame_t frame;
    frame.outer = default_level();
    frame.inner = default_level();
    frame.tunnel = TUNNEL_NONE;
    frame.vni = '0;
    frame.frame_len = CAL_FRAME_MIN_LEN;
    frame.vxlan_port = 16'd4789;
    return frame;
  endfunction

  // BUILDERS

  // Appends one level and records where its length fields sit for patching.
  function automatic void put_level(ref cal_bytes_t bytes, input cal_frame_level_t level,
                                    input bit l4_header_only, output int l3_start,
                                    output int l4_start);
    /* verilator no_inline_task */
    logic [15:0] tpid;
    put32(bytes, 32'h0200_0000 | level.dst_addr[31:0]);
    put16(bytes, 16'h0000);
    put32(bytes, 32'h0200_0001);
    put16(bytes, 16'h0000);
    for (int tag = 0; tag < level.tags; tag++) begin
      tpid = tag % 2 == 0 ? 16'h8100 : 16'h88A8;
      put16(bytes, tpid);
      put16(bytes, 16'(tag + 1));
    end
    case (level.l3)
      FRAME_L3_IPV4: put16(bytes, 16'h0800);
      FRAME_L3_IPV6: put16(bytes, 16'h86DD);
      default:       put16(bytes, level.ethertype);
    endcase
    l3_start = bytes.size();
    l4_start = -1;
    if (level.l3 == FRAME_L3_IPV4) begin
      bytes.push_back(8'h40 | 8'(5 + level.ipv4_option_words));
      bytes.push_back(8'h00);
      put16(bytes, 16'h0000);  // total length, patched
      put16(bytes, level.fragment_id[15:0]);
      put16(bytes, {
            2'b00,
            level.fragment && level.more_fragments,
            13'(level.fragment ? level.fragment_offset : 0)
            });
      bytes.push_back(8'd64);
      bytes.push_back(level.protocol);
      put16(bytes, 16'h0000);
      put32(bytes, level.src_addr[31:0]);
      put32(bytes, level.dst_addr[31:0]);
      for (int word = 0; word < level.ipv4_option_words; word++) put32(bytes, 32'h0101_0101);
    end else if (level.l3 == FRAME_L3_IPV6) begin
      logic [7:0] chain[$];
      put32(bytes, 32'h6000_0000);
      put16(bytes, 16'h0000);  // payload length, patched
      for (int ext = 0; ext < level.ipv6_extensions; ext++) begin
        chain.push_back(ext % 3 == 0 ? 8'd0 : (ext % 3 == 1 ? 8'd43 : 8'd60));
      end
      if (level.fragment) chain.push_back(8'd44);
      chain.push_back(level.protocol);
      bytes.push_back(chain[0]);
      bytes.push_back(8'd64);
      for (int index = 15; index >= 0; index--) bytes.push_back(level.src_addr[8*index+:8]);
      for (int index = 15; index >= 0; index--) bytes.push_back(level.dst_addr[8*index+:8]);
      for (int ext = 0; ext < chain.size() - 1; ext++) begin
        if (chain[ext] == 8'd44) begin
          bytes.push_back(chain[ext+1]);
          bytes.push_back(8'h00);
          put16(bytes, {13'(level.fragment_offset), 2'b00, level.more_fragments});
          put32(bytes, level.fragment_id);
        end else begin
          bytes.push_back(chain[ext+1]);
          bytes.push_back(8'(level.ipv6_ext_len));
          for (int pad = 2; pad < (level.ipv6_ext_len + 1) * 8; pad++) bytes.push_back(8'h00);
        end
      end
    end
    if (level.l3 != FRAME_L3_NONE && !(level.fragment && level.fragment_offset != 0)) begin
      l4_start = bytes.size();
      if (level.protocol == 8'd6) begin
        put16(bytes, level.src_port);
        put16(bytes, level.dst_port);
        if (!l4_header_only) begin
          put32(bytes, 32'h0000_0001);
          put32(bytes, 32'h0000_0000);
          put16(bytes, 16'h5010);
          put16(bytes, 16'hFFFF);
          put32(bytes, 32'h0000_0000);
        end
      end else if (level.protocol == 8'd17) begin
        put16(bytes, level.src_port);
        put16(bytes, level.dst_port);
        put16(bytes, 16'h0000);  // length, patched
        put16(bytes, 16'h0000);
      end
    end
  endfunction

  function automatic void patch_lengths(ref cal_bytes_t bytes, input cal_frame_level_t level,
                                        input int l3_start, input int l4_start, input int length);
    /* verilator no_inline_task */
    if (level.l3 == FRAME_L3_IPV4) set16(bytes, l3_start + 2, 16'(length - l3_start));
    if (level.l3 == FRAME_L3_IPV6) set16(bytes, l3_start + 4, 16'(length - l3_start - 40));
    if (l4_start >= 0 && level.protocol == 8'd17)
      set16(bytes, l4_start + 4, 16'(length - l4_start));
  endfunction

  function automatic cal_bytes_t build(input cal_frame_t frame);
    /* verilator no_inline_task */
    cal_bytes_t bytes;
    int outer_l3;
    int outer_l4;
    int inner_l3;
    int inner_l4;
    int length;
    cal_frame_level_t outer;
    outer = frame.outer;
    if (frame.tunnel == TUNNEL_VXLAN) begin
      outer.protocol = 8'd17;
      outer.dst_port = frame.vxlan_port;
    end else if (frame.tunnel == TUNNEL_NVGRE) begin
      outer.protocol = 8'd47;
    end
    put_level(bytes, outer, 1'b0, outer_l3, outer_l4);
    inner_l3 = -1;
    inner_l4 = -1;
    if (frame.tunnel == TUNNEL_VXLAN) begin
      put32(bytes, 32'h0800_0000);
      put32(bytes, {frame.vni, 8'h00});
    end else if (frame.tunnel == TUNNEL_NVGRE) begin
      put16(bytes, 16'h2000);
      put16(bytes, 16'h6558);
      put32(bytes, {frame.vni, 8'h00});
    end
    if (frame.tunnel != TUNNEL_NONE) put_level(bytes, frame.inner, 1'b0, inner_l3, inner_l4);
    length = frame.frame_len;
    if (length < CAL_FRAME_MIN_LEN) length = CAL_FRAME_MIN_LEN;
    if (length < bytes.size()) length = bytes.size();
    while (bytes.size() < length) bytes.push_back(8'($urandom()));
    patch_lengths(bytes, outer, outer_l3, outer_l4, length);
    if (frame.tunnel != TUNNEL_NONE) patch_lengths(bytes, frame.inner, inner_l3, inner_l4, length);
    return bytes;
  endfunction

  // Header window: bytes past the frame are filled with noise the engine must ignore.
  function automatic logic [HDR_WIDTH-1:0] window(input cal_bytes_t bytes);
    /* verilator no_inline_task */
    logic [HDR_WIDTH-1:0] data;
    for (int index = 0; index < HDR_BYTES; index++) begin
      if (index < bytes.size()) data[8*index+:8] = bytes[index];
      else data[8*index+:8] = 8'($urandom());
    end
    return data;
  endfunction

  // Offset of the outer L3 header, for tests that corrupt it.
  function automatic int outer_l3_offset(input cal_frame_t frame);
    /* verilator no_inline_task */
    return 14 + 4 * frame.outer.tags;
  endfunction

  // RANDOM FLOWS
  function automatic cal_frame_level_t random_level(input int ipv6_percent, input int tcp_percent);
    /* verilator no_inline_task */
    cal_frame_level_t level;
    bit               ipv6;
    bit               tcp;
    level = default_level();
    ipv6 = $urandom_range(99) < ipv6_percent;
    level.l3 = ipv6 ? FRAME_L3_IPV6 : FRAME_L3_IPV4;
    if (level.l3 == FRAME_L3_IPV4) begin
      level.src_addr = {96'd0, 8'd10, 24'($urandom())};
      level.dst_addr = {96'd0, 8'd192, 24'($urandom())};
    end else begin
      level.src_addr = {32'h2001_0db8, $urandom(), $urandom(), $urandom()};
      level.dst_addr = {32'hfd00_0000, $urandom(), $urandom(), $urandom()};
    end
    tcp = $urandom_range(99) < tcp_percent;
    level.protocol = tcp ? 8'd6 : 8'd17;
    level.src_port = 16'($urandom_range(65535, 1024));
    level.dst_port = 16'($urandom_range(1023, 1));
    return level;
  endfunction

  // FRAGMENTS
  function automatic int ip_header_len(input cal_frame_level_t level);
    /* verilator no_inline_task */
    if (level.l3 == FRAME_L3_IPV4) return 20 + 4 * level.ipv4_option_words;
    if (level.l3 == FRAME_L3_IPV6) begin
      return 40 + level.ipv6_extensions * (level.ipv6_ext_len + 1) * 8 + (level.fragment ? 8 : 0);
    end
    return 0;
  endfunction

  // Start of the IP header that carries the fragment, outer or inner.
  function automatic int fragment_l3_start(input cal_frame_t frame, input bit inner);
    /* verilator no_inline_task */
    int start;
    start = 14 + 4 * frame.outer.tags;
    if (!inner) return start;
    start += ip_header_len(frame.outer) + (frame.tunnel == TUNNEL_VXLAN ? 16 : 8);
    return start + 14 + 4 * frame.inner.tags;
  endfunction

  // One fragment of a datagram, carrying payload bytes from offset * 8 on. The frame
  // length is set so that the IP lengths give exactly that payload.
  function automatic cal_frame_t fragment_frame(input cal_frame_t frame, input bit inner,
                                                input int offset, input int payload,
                                                input bit more);
    /* verilator no_inline_task */
    cal_frame_level_t level;
    level = inner ? frame.inner : frame.outer;
    level.fragment = 1'b1;
    level.fragment_offset = offset;
    level.more_fragments = more;
    if (inner) frame.inner = level;
    else frame.outer = level;
    frame.frame_len = fragment_l3_start(frame, inner) + ip_header_len(level) + payload;
    return frame;
  endfunction

endpackage
