// Range check and merge of one fragment against its series state.
module cal_frag_ranges
  import cal_pkg::*;
  import cal_frag_pkg::*;
(
    input  cal_frag_state_t                       state_in,
    input  logic            [FRAG_BYTE_WIDTH-1:0] start,
    input  logic            [FRAG_BYTE_WIDTH-1:0] stop,
    input  logic                                  first,           // offset zero
    input  logic                                  last,            // more fragments flag clear
    output logic                                  ranges_overlap,
    output logic                                  ranges_invalid,  // refused by a series rule
    output logic                                  ranges_full,
    output cal_frag_state_t                       state_out,
    output logic                                  ranges_complete  // the datagram is covered
);

  logic                                   left_hit;
  logic                                   right_hit;
  logic                                   first_held;
  logic                                   ends_below;
  logic            [FRAG_COUNT_WIDTH-1:0] left_slot;
  logic            [FRAG_COUNT_WIDTH-1:0] right_slot;
  logic            [FRAG_COUNT_WIDTH-1:0] last_slot;
  cal_frag_range_t                        merged;

  // Compare with every held range
  always_comb begin
    ranges_overlap = 1'b0;
    left_hit       = 1'b0;
    right_hit      = 1'b0;
    left_slot      = '0;
    right_slot     = '0;
    first_held     = 1'b0;
    ends_below     = 1'b0;
    for (int unsigned slot = 0; slot < FRAG_RANGES; slot++) begin
      if (FRAG_COUNT_WIDTH'(slot) < state_in.count) begin
        if ((state_in.ranges[slot].start < stop) && (start < state_in.ranges[slot].stop)) begin
          ranges_overlap = 1'b1;
        end
        if (state_in.ranges[slot].start == '0) begin
          first_held = 1'b1;
        end
        if (stop < state_in.ranges[slot].stop) begin
          ends_below = 1'b1;
        end
        if (state_in.ranges[slot].stop == start) begin
          left_hit  = 1'b1;
          left_slot = FRAG_COUNT_WIDTH'(slot);
        end
        if (state_in.ranges[slot].start == stop) begin
          right_hit  = 1'b1;
          right_slot = FRAG_COUNT_WIDTH'(slot);
        end
      end
    end

    // Length limits
    if (state_in.total_known && (stop > state_in.total)) begin
      ranges_overlap = 1'b1;
    end
    if (last && state_in.total_known && (stop != state_in.total)) begin
      ranges_overlap = 1'b1;
    end
  end

  // Series rules that the byte compare cannot see. An empty range shares no byte with anything,
  // so its exact duplicate is found by the two end matches instead, and held ranges never
  // touch, so both matches name the same empty range. Only a first fragment records a range
  // that starts at zero, and merges keep that start, so a held start of zero means the series
  // has its first fragment. The flag is a separate output, so that it joins the refusal beside
  // the range-full check and not behind the overlap compare.
  assign ranges_invalid = ((start == stop) && left_hit && right_hit) || (first && first_held)
      || (last && ends_below);

  assign ranges_full = !ranges_overlap && (state_in.count == FRAG_COUNT_WIDTH'(FRAG_RANGES))
      && !left_hit && !right_hit;

  // Merge
  // A range adjacent on both sides joins its neighbours, and the last held range fills the
  // slot that the right neighbour leaves.
  assign last_slot = state_in.count - 1'b1;

  always_comb begin
    merged.start = state_in.ranges[left_slot].start;
    merged.stop  = state_in.ranges[right_slot].stop;
    state_out    = state_in;
    if (last) begin
      state_out.total_known = 1'b1;
      state_out.total       = stop;
    end
    if (left_hit && right_hit) begin
      state_out.ranges[left_slot[2:0]] = merged;
      if (right_slot != last_slot) begin
        state_out.ranges[right_slot[2:0]] = (left_slot == last_slot) ? merged
            : state_in.ranges[last_slot[2:0]];
      end
      state_out.count = state_in.count - 1'b1;
    end else if (left_hit) begin
      state_out.ranges[left_slot[2:0]].stop = stop;
    end else if (right_hit) begin
      state_out.ranges[right_slot[2:0]].start = start;
    end else if (state_in.count < FRAG_COUNT_WIDTH'(FRAG_RANGES)) begin
      state_out.ranges[state_in.count[2:0]].start = start;
      state_out.ranges[state_in.count[2:0]].stop  = stop;
      state_out.count                             = state_in.count + 1'b1;
    end
  end

  assign ranges_complete = state_out.total_known && (state_out.count == FRAG_COUNT_WIDTH'(1))
      && (state_out.ranges[0].start == '0) && (state_out.ranges[0].stop == state_out.total);

endmodule
