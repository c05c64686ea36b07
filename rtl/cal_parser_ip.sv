// IPv4 and IPv6 fixed header decode at one candidate start.
module cal_parser_ip
  import cal_pkg::*;
  import cal_parser_pkg::*;
#(
    parameter int unsigned START = 0  // byte index
) (
    input  logic           [      HDR_WIDTH-1:0] window,
    input  logic           [FRAME_LEN_WIDTH-1:0] frame_len,
    output cal_parser_ip_t                       ip
);

  localparam int unsigned EndWidth = FRAME_LEN_WIDTH + 3;

  // A check only applies when the bytes it reads lie inside the window.
  localparam bit VersionReadable = START < HDR_BYTES;
  localparam bit TotalLengthReadable = START + 4 <= HDR_BYTES;
  localparam bit FixedInWindow = START + IPV4_HEADER_BYTES <= HDR_BYTES;
  localparam bit PayloadLengthReadable = START + 6 <= HDR_BYTES;

  logic [         3:0] version;
  logic [         3:0] ihl;
  logic [        15:0] total_length;
  logic [         1:0] unused_flags;  // reserved, DF
  logic                more_fragments;
  logic [        12:0] fragment_offset;
  logic [         7:0] protocol;
  logic [        15:0] payload_length;
  logic [         7:0] next_header;
  logic [         5:0] v4_header_bytes;
  logic                ihl_short;
  logic                v4_key_readable;
  logic [EndWidth-1:0] frame_end;
  logic [EndWidth-1:0] v4_header_end;
  logic [EndWidth-1:0] v4_datagram_end;
  logic [EndWidth-1:0] v6_datagram_end;

  assign {version, ihl} = window_byte(window, START);
  assign total_length = window_half(window, START + 2);
  assign {unused_flags, more_fragments, fragment_offset} = window_half(window, START + 6);
  assign protocol = window_byte(window, START + 9);
  assign payload_length = window_half(window, START + 4);
  assign next_header = window_byte(window, START + 6);
  assign frame_end = EndWidth'(frame_len);

  // IPV4
  assign ihl_short = ihl < 4'd5;
  assign v4_header_bytes = ihl_short ? 6'(IPV4_HEADER_BYTES) : {ihl, 2'b00};
  assign v4_header_end = EndWidth'(START) + EndWidth'(v4_header_bytes);
  assign v4_datagram_end = EndWidth'(START) + EndWidth'(total_length);

  assign ip.v4_bad = VersionReadable && ((version != 4'd4) || ihl_short);
  assign ip.v4_length_bad = TotalLengthReadable &&
      ((total_length < 16'({ihl, 2'b00})) || (v4_datagram_end > frame_end));
  assign ip.v4_cut_frame = v4_header_end > frame_end;
  assign ip.v4_cut_window = v4_header_end > EndWidth'(HDR_BYTES);
  assign ip.v4_ihl = ihl;
  assign ip.v4_next = next_class(protocol, 1'b0);

  // A fragment is marked only when the series key in the fixed 20 bytes can be read. Cut
  // options, a bad version or a short IHL do not prevent it.
  assign v4_key_readable = FixedInWindow && (EndWidth'(START + IPV4_HEADER_BYTES) <= frame_end);
  assign ip.v4_fragment = v4_key_readable && (more_fragments || (fragment_offset != '0));
  assign ip.v4_nonfirst = v4_key_readable && (fragment_offset != '0);

  // IPV6
  assign v6_datagram_end = EndWidth'(START + IPV6_HEADER_BYTES) + EndWidth'(payload_length);

  assign ip.v6_bad = VersionReadable && (version != 4'd6);
  assign ip.v6_length_bad = PayloadLengthReadable && (v6_datagram_end > frame_end);
  assign ip.v6_cut_frame = EndWidth'(START + IPV6_HEADER_BYTES) > frame_end;
  assign ip.v6_cut_window = (START + IPV6_HEADER_BYTES) > HDR_BYTES;
  assign ip.v6_next = next_class(next_header, 1'b1);

endmodule
