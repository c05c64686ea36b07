// Stage, hold and result checks for the parser.
module cal_parser_sva
  import cal_pkg::*;
  import cal_parser_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       pipe_hold,
    input logic                                       hdr_accept,
    input logic                 [                7:0] parser_valid_stages,
    input logic                 [                7:0] parser_epoch_stages,
    input logic                                       parser_valid_s7,
    input cal_parse_t                                 parser_result_s7,
    input cal_sideband_t                              parser_sideband_s7,
    input cal_sideband_t                              sideband_s6,
    input logic                                       outer_active_s3,
    input logic                                       outer_upper_s3,
    input logic                 [      POSITIONS-1:0] outer_upper_at_s3,
    input logic                 [      POSITIONS-1:0] outer_protocol_at_s3,
    input logic                 [      POSITIONS-1:0] outer_fragment_at_s3,
    input logic                                       inner_active_s6,
    input logic                 [      POSITIONS-1:0] inner_upper_at_s6,
    input logic                 [      POSITIONS-1:0] inner_protocol_at_s6,
    input logic                 [      POSITIONS-1:0] inner_fragment_at_s6,
    input cal_l3_e                                    inner_l3_type_s4,
    input logic                 [INNER_L3_STARTS-1:0] inner_start_s4,
    input logic                 [OUTER_L3_STARTS-1:0] outer_start_s1,
    input cal_parser_walk_t                           outer_walk_s6,
    input cal_parser_walk_t                           inner_walk_s6,
    input cal_parser_outer_l2_t                       outer_l2_s6,
    input cal_parser_tunnel_t                         tunnel_s6,
    input logic                 [FRAME_LEN_WIDTH-1:0] frame_len_s6,
    input logic                                       mac_error_s6
);

  // STAGE HANDSHAKE
  accept_without_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_accept |-> !pipe_hold)
  else $error("%m: header accepted while the pipeline holds");

  stages_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !pipe_hold |=> parser_valid_stages == {$past(
      parser_valid_stages[6:0]
  ), $past(
      hdr_accept
  )})
  else $error("%m: stage valid bits did not advance");

  stages_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_hold |=> $stable(
      parser_valid_stages
  ) && $stable(
      parser_epoch_stages
  ))
  else $error("%m: stage valid bits moved under hold");

  result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_hold && parser_valid_s7 |=>
      parser_valid_s7 && $stable(
      parser_result_s7
  ) && $stable(
      parser_sideband_s7
  ))
  else $error("%m: result register changed under hold");

  sideband_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_hold && parser_valid_stages[6] |=> parser_sideband_s7 == $past(
      sideband_s6
  ))
  else $error("%m: sideband did not travel with its header");

  valid_s7_is_stage :
  assert property (@(posedge clk) disable iff (!rst_n) parser_valid_s7 == parser_valid_stages[7])
  else $error("%m: S7 valid differs from the stage vector");

  // RESULT
  result_known :
  assert property (@(posedge clk) disable iff (!rst_n) parser_valid_s7 |-> !$isunknown(
      {parser_result_s7, parser_sideband_s7}
  ))
  else $error("%m: unknown bits in a valid result");

  exception_from_parser :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 |-> parser_result_s7.exception <= EXC_UNSUPPORTED)
  else $error("%m: parser raised a code of the fragment table");

  key_meta_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 |-> parser_result_s7.key.meta.port == parser_sideband_s7.port)
  else $error("%m: key port differs from the header port");

  key_encodings :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 |->
      (parser_result_s7.key.meta.l3_type != L3_RSVD) &&
      (parser_result_s7.key.meta.tunnel_type != TUNNEL_RSVD) &&
      (parser_result_s7.rss.kind <= RSS_V6_4))
  else $error("%m: reserved encoding in the key or RSS kind");

  l3_profile_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 && parser_result_s7.key.meta.profile[1] |->
      (parser_result_s7.key.src_port == '0) && (parser_result_s7.key.dst_port == '0) &&
      (parser_result_s7.key.protocol == '0) && (parser_result_s7.key.vni == '0))
  else $error("%m: L3 profile key holds L4 fields");

  non_ip_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 && (parser_result_s7.key.meta.l3_type == L3_NONE) |->
      (parser_result_s7.key.src_addr == '0) && (parser_result_s7.key.dst_addr == '0) &&
      (parser_result_s7.key.src_port == '0) && (parser_result_s7.key.dst_port == '0) &&
      (parser_result_s7.key.protocol == '0))
  else $error("%m: non-IP key holds IP fields");

  rss_none_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 && (parser_result_s7.rss.kind == RSS_NONE) |-> parser_result_s7.rss == '0)
  else $error("%m: RSS tuple without a kind");

  rss_ipv4_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 && ((parser_result_s7.rss.kind == RSS_V4_2) ||
                          (parser_result_s7.rss.kind == RSS_V4_4)) |->
      (parser_result_s7.rss.src_addr[IP_ADDR_WIDTH-1:32] == '0) &&
      (parser_result_s7.rss.dst_addr[IP_ADDR_WIDTH-1:32] == '0))
  else $error("%m: IPv4 RSS address wider than 32 bits");

  // Without a tunnel the marked fragment is the outer header, which RSS also hashes.
  rss_fragment_two_tuple :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 && parser_result_s7.frag.is_fragment &&
      (parser_result_s7.key.meta.tunnel_type == TUNNEL_NONE) |->
      (parser_result_s7.rss.kind != RSS_V4_4) && (parser_result_s7.rss.kind != RSS_V6_4))
  else $error("%m: fragment hashed on its ports");

  fragment_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_s7 |->
      (parser_result_s7.frag.is_fragment ?
       ((parser_result_s7.frag.is_first == (parser_result_s7.frag.offset == '0)) &&
        ((parser_result_s7.frag.series.version == 8'd4) ||
         (parser_result_s7.frag.series.version == 8'd6))) :
       (parser_result_s7.frag == '0)))
  else $error("%m: fragment information inconsistent");

  // EXCEPTION PRECEDENCE
  mac_error_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_hold && parser_valid_stages[6] |=>
      (parser_result_s7.exception == EXC_MAC_ERROR) == $past(
      mac_error_s6
  ))
  else $error("%m: MAC error flag and MAC_ERROR code differ");

  // A cut or unsupported header ends the walk before any upper-layer header.
  outer_stop_before_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_stages[6] &&
      (outer_walk_s6.cut_frame || outer_walk_s6.cut_window || outer_walk_s6.unsupported) |->
      !outer_walk_s6.upper)
  else $error("%m: outer walk went on past a cut or unsupported header");

  inner_stop_before_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_stages[6] &&
      (inner_walk_s6.cut_frame || inner_walk_s6.cut_window || inner_walk_s6.unsupported) |->
      !inner_walk_s6.upper)
  else $error("%m: inner walk went on past a cut or unsupported header");

  outer_cut_frame_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pipe_hold && parser_valid_stages[6] && !mac_error_s6 && outer_walk_s6.cut_frame |=>
      parser_result_s7.exception == EXC_TRUNCATED)
  else $error("%m: outer header cut by the frame without TRUNCATED");

  // FRAGMENT SERIES KEY
  // The key of a marked fragment ends with the fixed IPv4 header or with the IPv6 Fragment
  // header. A mark without a known end is taken as unreadable.
  localparam int unsigned KeyEndWidth = FRAME_LEN_WIDTH + 1;

  logic [KeyEndWidth-1:0] outer_key_end;
  logic [KeyEndWidth-1:0] inner_key_end;
  logic                   outer_key_ok;
  logic                   inner_key_ok;

  always_comb begin
    outer_key_end = '1;
    for (int unsigned candidate = 0; candidate < OUTER_L3_STARTS; candidate++) begin
      if (outer_l2_s6.start[candidate] && (outer_l2_s6.l3_type == L3_IPV4)) begin
        outer_key_end = KeyEndWidth'(4 * (OUTER_L3_FIRST + candidate) + OUTER_ALIGN +
                                     IPV4_HEADER_BYTES);
      end
    end
    for (int unsigned position = 0; position < POSITIONS; position++) begin
      if (outer_walk_s6.fragment_at[position] && (outer_l2_s6.l3_type == L3_IPV6)) begin
        outer_key_end = KeyEndWidth'(4 * position + OUTER_ALIGN + FRAGMENT_HEADER_BYTES);
      end
    end
  end

  always_comb begin
    inner_key_end = '1;
    for (int unsigned candidate = 0; candidate < INNER_L3_STARTS; candidate++) begin
      if (tunnel_s6.inner_start[candidate] && (tunnel_s6.inner_l3_type == L3_IPV4)) begin
        inner_key_end = KeyEndWidth'(4 * (INNER_L3_FIRST + candidate) + INNER_ALIGN +
                                     IPV4_HEADER_BYTES);
      end
    end
    for (int unsigned position = 0; position < POSITIONS; position++) begin
      if (inner_walk_s6.fragment_at[position] && (tunnel_s6.inner_l3_type == L3_IPV6)) begin
        inner_key_end = KeyEndWidth'(4 * position + INNER_ALIGN + FRAGMENT_HEADER_BYTES);
      end
    end
  end

  assign outer_key_ok = !outer_walk_s6.fragment_seen ||
      ((outer_key_end <= KeyEndWidth'(frame_len_s6)) && (outer_key_end <= KeyEndWidth'(HDR_BYTES)));
  assign inner_key_ok = !inner_walk_s6.fragment_seen ||
      ((inner_key_end <= KeyEndWidth'(frame_len_s6)) && (inner_key_end <= KeyEndWidth'(HDR_BYTES)));

  fragment_key_readable :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_stages[6] |-> outer_key_ok && inner_key_ok)
  else $error("%m: fragment marked with a series key past the frame or the window");

  // WALK INVARIANTS
  logic outer_start_ok;
  logic outer_upper_ok;
  logic outer_protocol_ok;
  logic outer_fragment_ok;
  logic outer_positions_ok;
  logic inner_start_ok;
  logic inner_upper_ok;
  logic inner_protocol_ok;
  logic inner_fragment_ok;
  logic inner_positions_ok;

  assign outer_start_ok = $onehot(outer_start_s1);
  assign outer_upper_ok = outer_upper_s3 ? $onehot(outer_upper_at_s3) : $onehot0(outer_upper_at_s3);
  assign outer_protocol_ok = $onehot0(outer_protocol_at_s3);
  assign outer_fragment_ok = $onehot0(outer_fragment_at_s3);
  assign outer_positions_ok = outer_upper_ok && outer_protocol_ok && outer_fragment_ok;

  assign inner_start_ok = $onehot(inner_start_s4);
  assign inner_upper_ok = $onehot0(inner_upper_at_s6);
  assign inner_protocol_ok = $onehot0(inner_protocol_at_s6);
  assign inner_fragment_ok = $onehot0(inner_fragment_at_s6);
  assign inner_positions_ok = inner_upper_ok && inner_protocol_ok && inner_fragment_ok;

  outer_start_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) parser_valid_stages[1] |-> outer_start_ok)
  else $error("%m: outer L3 start not one-hot");

  outer_walk_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) parser_valid_stages[3] |-> outer_positions_ok)
  else $error("%m: outer walk positions not one-hot");

  outer_walk_ended :
  assert property (@(posedge clk) disable iff (!rst_n) parser_valid_stages[3] |-> !outer_active_s3)
  else $error("%m: outer walk still active after its last step");

  inner_start_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_stages[4] && (inner_l3_type_s4 != L3_NONE) |-> inner_start_ok)
  else $error("%m: inner L3 start not one-hot");

  inner_walk_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      parser_valid_stages[6] |-> inner_positions_ok && !inner_active_s6)
  else $error("%m: inner walk positions not one-hot or walk unfinished");

endmodule

bind cal_parser cal_parser_sva u_cal_parser_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_hold           (pipe_hold),
    .hdr_accept          (hdr_accept),
    .parser_valid_stages (parser_valid_stages),
    .parser_epoch_stages (parser_epoch_stages),
    .parser_valid_s7     (parser_valid_s7),
    .parser_result_s7    (parser_result_s7),
    .parser_sideband_s7  (parser_sideband_s7),
    .sideband_s6         (sideband_q[6]),
    .outer_active_s3     (outer_walk_s3.active),
    .outer_upper_s3      (outer_walk_s3.upper),
    .outer_upper_at_s3   (outer_walk_s3.upper_at),
    .outer_protocol_at_s3(outer_walk_s3.protocol_at),
    .outer_fragment_at_s3(outer_walk_s3.fragment_at),
    .inner_active_s6     (inner_walk_s6.active),
    .inner_upper_at_s6   (inner_walk_s6.upper_at),
    .inner_protocol_at_s6(inner_walk_s6.protocol_at),
    .inner_fragment_at_s6(inner_walk_s6.fragment_at),
    .inner_l3_type_s4    (tunnel_q[4].inner_l3_type),
    .inner_start_s4      (tunnel_q[4].inner_start),
    .outer_start_s1      (outer_l2_q[1].start),
    .outer_walk_s6       (outer_walk_q[6]),
    .inner_walk_s6       (inner_walk_s6),
    .outer_l2_s6         (outer_l2_q[6]),
    .tunnel_s6           (tunnel_q[6]),
    .frame_len_s6        (context_q[6].frame_len),
    .mac_error_s6        (context_q[6].mac_error)
);
