// S8 of the fragment table: key RAM read, series compare and the patch of later allocations.
module cal_frag_view
  import cal_pkg::*;
  import cal_frag_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  pipe_hold,
    input  logic                                  parser_valid_s7,
    // Only the fragment fields, the exception and the handle are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cal_parse_t                            parser_result_s7,
    input  cal_sideband_t                         parser_sideband_s7,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             [FRAG_SET_WIDTH-1:0] hash_frag_set_s7,
    // RAM read
    output logic                                  view_lookup_read,
    output logic             [FRAG_SET_WIDTH-1:0] view_lookup_set,
    input  cal_frag_entry_t  [     FRAG_WAYS-1:0] banks_entry,
    // allocation at D
    input  cal_frag_update_t                      decide_update_d,
    input  cal_frag_name_t                        decide_name_d,
    // entry flops of the set
    input  logic             [     FRAG_WAYS-1:0] table_set_valid,
    output logic             [FRAG_SET_WIDTH-1:0] view_set_s8,
    output logic                                  view_valid_s8,
    output cal_frag_header_t                      view_header_s8,
    output cal_frag_view_t                        view_s8,
    output cal_frag_ticks_t                       view_created_s8
);

  logic                             stage_enable;
  logic                             s7_lookup;
  cal_frag_name_t                   s7_name;
  logic                             fresh_q;
  logic                             read_alloc_q;
  cal_frag_update_t                 read_update_q;  // allocation in the cycle of the read
  cal_frag_update_t                 read_update;
  logic                             read_same_q;
  cal_frag_view_t                   capture_q;
  cal_frag_view_t                   read_view;
  cal_frag_view_t                   fresh_view;
  cal_frag_view_t                   held_view;
  logic             [FRAG_WAYS-1:0] way_named;
  logic             [FRAG_WAYS-1:0] way_written;

  // S7 READ
  // Every fragment without a parser exception looks up its series, and so does a first
  // fragment with any parser exception except a MAC error, because it writes its code back.
  assign stage_enable = !pipe_hold;
  assign s7_lookup = parser_result_s7.frag.is_fragment
      && ((parser_result_s7.exception == EXC_NONE)
          || (parser_result_s7.frag.is_first && (parser_result_s7.exception != EXC_MAC_ERROR)));
  assign view_lookup_read = stage_enable && parser_valid_s7 && s7_lookup;
  assign view_lookup_set = hash_frag_set_s7;
  assign s7_name.series = parser_result_s7.frag.series;
  assign s7_name.scope = parser_result_s7.frag.vni;

  // S8 REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_valid_s8 <= 1'b0;
      fresh_q       <= 1'b0;
    end else if (stage_enable) begin
      view_valid_s8 <= parser_valid_s7;
      fresh_q       <= view_lookup_read;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable) begin
      view_header_s8.lookup         <= s7_lookup;
      view_header_s8.is_first       <= parser_result_s7.frag.is_first;
      view_header_s8.more_fragments <= parser_result_s7.frag.more_fragments;
      view_header_s8.offset         <= parser_result_s7.frag.offset;
      view_header_s8.payload_len    <= parser_result_s7.frag.payload_len;
      view_header_s8.exception      <= parser_result_s7.exception;
      view_header_s8.set            <= hash_frag_set_s7;
      view_header_s8.name           <= s7_name;
      view_header_s8.handle         <= parser_sideband_s7.handle;
    end
  end

  // An allocation written in the cycle of the read is missing from the read data, and its way
  // reads back undefined, so it is kept with the result of its name compare and applied here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_alloc_q <= 1'b0;
    end else begin
      read_alloc_q <= decide_update_d.valid;
    end
  end

  always_ff @(posedge clk) begin
    read_update_q <= decide_update_d;
    read_same_q   <= decide_name_d == s7_name;
  end

  always_comb begin
    read_update       = read_update_q;
    read_update.valid = read_alloc_q;
  end

  assign view_set_s8 = view_header_s8.set;

  // SERIES COMPARE
  // The way written in the read cycle is left out here, before the ways are reduced to one
  // match, because its undefined data could name the series and hide the real match.
  always_comb begin
    read_view = '0;
    for (int unsigned way = 0; way < FRAG_WAYS; way++) begin
      way_named[way] = banks_entry[way].name == view_header_s8.name;
      way_written[way] = read_alloc_q && (read_update_q.set == view_header_s8.set)
          && (read_update_q.way == FRAG_WAY_WIDTH'(way));
      read_view.created[way] = banks_entry[way].created;
      if (way_named[way] && table_set_valid[way] && !way_written[way]) begin
        read_view.match = 1'b1;
        read_view.way   = FRAG_WAY_WIDTH'(way);
      end
    end
  end

  assign fresh_view = frag_view_patch(read_view, view_header_s8.set, read_same_q, read_update);

  // The RAM data is valid only in the cycle after the read, so the view is kept in the
  // capture register while S8 holds, and every allocation at D refreshes it.
  assign held_view = fresh_q ? fresh_view : capture_q;
  assign view_created_s8 = held_view.created;
  assign view_s8 = frag_view_patch(
      held_view, view_header_s8.set, decide_name_d == view_header_s8.name, decide_update_d
  );

  always_ff @(posedge clk) begin
    if (view_valid_s8) begin
      capture_q <= view_s8;
    end
  end

endmodule
