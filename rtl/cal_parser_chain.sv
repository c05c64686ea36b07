// Steps of the IPv6 extension header walk, resolved by one-hot position muxes.
module cal_parser_chain
  import cal_pkg::*;
  import cal_parser_pkg::*;
#(
    parameter int unsigned STEPS = 2
) (
    input  cal_parser_walk_t                 walk_in,
    input  cal_parser_hop_t  [POSITIONS-1:0] hop,
    output cal_parser_walk_t                 walk_out
);

  // SUCCESSORS
  // Position p + 2 * (Hdr Ext Len + 1) for every options header candidate
  logic [POSITIONS-1:0] option_next[POSITIONS];

  always_comb begin
    for (int unsigned position = 0; position < POSITIONS; position++) begin
      option_next[position] = '0;
      for (int unsigned length = 0; length < 2 ** EXT_LENGTH_WIDTH; length++) begin
        if (position + 2 * (length + 1) < POSITIONS) begin
          option_next[position][position+2*(length+1)] =
              hop[position].length == EXT_LENGTH_WIDTH'(length);
        end
      end
    end
  end

  function automatic cal_parser_walk_t walk_step(input cal_parser_walk_t walk);
    cal_parser_walk_t                 next_walk;
    logic                             cut_frame;
    logic                             cut_window;
    logic                             nonfirst;
    logic             [          2:0] kind;
    logic             [POSITIONS-1:0] option_successor;
    logic             [POSITIONS-1:0] successor;

    cut_frame = 1'b0;
    cut_window = 1'b0;
    nonfirst = 1'b0;
    kind = '0;
    option_successor = '0;
    for (int unsigned position = 0; position < POSITIONS; position++) begin
      cut_frame |= walk.at[position] &&
          (walk.at_fragment ? hop[position].fragment_cut_frame : hop[position].option_cut_frame);
      cut_window |= walk.at[position] &&
          (walk.at_fragment ? hop[position].fragment_cut_window : hop[position].option_cut_window);
      nonfirst |= walk.at[position] && hop[position].fragment_nonfirst;
      kind |= walk.at[position] ? hop[position].next : 3'd0;
      option_successor |= walk.at[position] ? option_next[position] : '0;
    end
    successor = walk.at_fragment ? (walk.at << (FRAGMENT_HEADER_BYTES / 4)) : option_successor;

    next_walk = walk;
    if (walk.active) begin
      next_walk.protocol_fixed = 1'b0;
      next_walk.protocol_at = walk.at;
      if (cut_frame || cut_window) begin
        next_walk.active = 1'b0;
        next_walk.cut_frame = cut_frame;
        next_walk.cut_window = cut_window;
        // The walk marks a Fragment header on arrival. A cut one holds no readable series key,
        // so the mark is taken back here.
        next_walk.fragment_seen = walk.fragment_seen && !walk.at_fragment;
      end else if (walk.at_fragment && nonfirst) begin
        next_walk.active   = 1'b0;
        next_walk.nonfirst = 1'b1;
      end else begin
        next_walk = walk_arrive(next_walk, successor, cal_next_e'(kind));
      end
    end
    return next_walk;
  endfunction

  cal_parser_walk_t stage_walk[STEPS+1];

  always_comb begin
    stage_walk[0] = walk_in;
    for (int unsigned step = 0; step < STEPS; step++) begin
      stage_walk[step+1] = walk_step(stage_walk[step]);
    end
  end

  assign walk_out = stage_walk[STEPS];

endmodule
