// IPv6 extension header decode at one candidate start.
module cal_parser_hop
  import cal_pkg::*;
  import cal_parser_pkg::*;
#(
    parameter int unsigned START = 0  // byte index
) (
    input  logic            [      HDR_WIDTH-1:0] window,
    input  logic            [FRAME_LEN_WIDTH-1:0] frame_len,
    output cal_parser_hop_t                       hop
);

  localparam int unsigned EndWidth = FRAME_LEN_WIDTH + 1;
  localparam int unsigned LengthReadable = (START + 2 <= HDR_BYTES) ? 1 : 0;

  logic [         7:0] next_header;
  logic [         7:0] length;
  logic [        12:0] fragment_offset;
  logic [EndWidth-1:0] frame_end;

  assign next_header     = window_byte(window, START);
  assign length          = window_byte(window, START + 1);
  assign fragment_offset = 13'(window_half(window, START + 2) >> 3);
  assign frame_end       = EndWidth'(frame_len);

  assign hop.next        = next_class(next_header, 1'b1);
  assign hop.length      = length[EXT_LENGTH_WIDTH-1:0];

  // A start at the window end cannot show its length. The header is then taken at its 8-byte
  // minimum, which decides between a cut by the frame and a cut by the window alone.
  if (LengthReadable != 0) begin : g_length
    logic [EndWidth-1:0] option_end;

    // (Hdr Ext Len + 1) * 8 bytes
    assign option_end = EndWidth'(START) + EndWidth'({length, 3'b000}) + EndWidth'(8);
    assign hop.option_cut_frame = option_end > frame_end;
    assign hop.option_cut_window = option_end > EndWidth'(HDR_BYTES);
  end else begin : g_no_length
    logic unused_length;

    assign unused_length = ^length;
    assign hop.option_cut_frame = EndWidth'(START + 8) > frame_end;
    assign hop.option_cut_window = 1'b1;
  end

  assign hop.fragment_cut_frame  = EndWidth'(START + FRAGMENT_HEADER_BYTES) > frame_end;
  assign hop.fragment_cut_window = (START + FRAGMENT_HEADER_BYTES) > HDR_BYTES;
  assign hop.fragment_nonfirst   = fragment_offset != '0;

endmodule
