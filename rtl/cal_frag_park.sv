// Park pool of the fragment table: per-series lists, release in order and the release port.
module cal_frag_park
  import cal_pkg::*;
  import cal_frag_pkg::*;
#(
    parameter  int unsigned Sets       = FRAG_SETS,
    localparam int unsigned Entries    = Sets * FRAG_WAYS,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,
    input logic [ACTION_WIDTH-1:0] cfg_exception_action,
    // lists of the set at D
    input logic [FRAG_SET_WIDTH-1:0] decide_set_d,
    output logic [FRAG_WAYS-1:0] park_set_parked,  // live slots per way
    output logic park_full,
    // park at D
    input logic decide_park_d,
    input logic [FRAG_INDEX_WIDTH-1:0] decide_park_entry_d,
    input logic decide_park_new_d,  // the series has no live slot
    input logic [HANDLE_WIDTH-1:0] decide_park_handle_d,
    // series freed by a timeout
    input logic decide_timeout_d,
    input logic [FRAG_WAYS-1:0] decide_timeout_ways_d,
    input logic sweep_timeout,
    input logic [FRAG_SET_WIDTH-1:0] sweep_timeout_set,
    input logic [FRAG_WAYS-1:0] sweep_timeout_ways,
    input logic flush,
    // release
    input logic [Entries-1:0] table_result_known,
    input logic release_port_free,  // the result RAM is free this cycle
    output logic park_release_wants,  // a slot waits for the result RAM
    output logic park_result_read,
    output logic [FRAG_INDEX_WIDTH-1:0] park_result_index,
    input cal_frag_result_t result_rdata,
    output logic frag_arb_release_valid,
    output cal_result_t frag_arb_release_result,
    input logic arb_frag_release_ready,
    // the last live slot of a series has left
    output logic park_last_left,
    output logic [FRAG_INDEX_WIDTH-1:0] park_last_entry,
    // entry whose live slots are asked for, outside D
    input logic [FRAG_INDEX_WIDTH-1:0] query_entry,
    output logic park_query_parked,
    output logic park_empty
);

  localparam int unsigned OutDepth = 2;

  typedef struct packed {
    cal_result_t                result;
    logic                       timeout;
    logic [FRAG_SLOT_WIDTH-1:0] slot;
  } release_t;

  cal_frag_slot_t [FRAG_PARK_SLOTS-1:0] slot_q;
  logic [FRAG_PARK_SLOTS-1:0][FRAG_SLOT_WIDTH-1:0] next_q;
  logic [FRAG_PARK_SLOTS-1:0][FRAG_INDEX_WIDTH-1:0] entry_q;
  logic [FRAG_PARK_SLOTS-1:0][HANDLE_WIDTH-1:0] handle_q;
  logic [FRAG_SLOT_COUNT_WIDTH-1:0] used_q;
  logic [FRAG_PARK_SLOTS-1:0] slot_live;
  logic [FRAG_PARK_SLOTS-1:0] slot_tail;
  logic [FRAG_PARK_SLOTS-1:0] candidate;
  logic any_candidate;
  logic any_dead;
  logic any_live;
  logic [FRAG_SLOT_WIDTH-1:0] candidate_slot;
  logic [FRAG_SLOT_WIDTH-1:0] dead_slot;
  logic [FRAG_SLOT_WIDTH-1:0] pick_start_q;  // first slot of the search, after the last pick
  logic [FRAG_PARK_SLOTS-1:0] above_start;
  logic [FRAG_PARK_SLOTS-1:0] candidate_live;
  logic [FRAG_PARK_SLOTS-1:0] candidate_dead;
  logic [FRAG_SLOT_WIDTH-1:0] lowest_candidate;
  logic [FRAG_SLOT_WIDTH-1:0] next_candidate;
  logic next_candidate_found;
  logic [FRAG_SLOT_WIDTH-1:0] lowest_dead;
  logic [FRAG_SLOT_WIDTH-1:0] next_dead;
  logic next_dead_found;
  logic candidate_reads;
  logic pick_dead;
  logic pick_has_next;
  logic [FRAG_SLOT_WIDTH-1:0] pick_next;
  logic [HANDLE_WIDTH-1:0] pick_handle;
  logic tail_found;
  logic [FRAG_SLOT_WIDTH-1:0] tail_slot;
  logic [FRAG_SLOT_WIDTH-1:0] free_slot;
  logic pick;
  logic [FRAG_SLOT_WIDTH-1:0] pick_slot;
  logic out_space;
  logic stage_valid_q;
  logic stage_timeout_q;
  logic [FRAG_SLOT_WIDTH-1:0] stage_slot_q;
  logic [HANDLE_WIDTH-1:0] stage_handle_q;
  release_t stage_release;
  release_t [OutDepth-1:0] out_q;
  logic [1:0] out_count_q;
  logic out_fire;
  logic [FRAG_SLOT_WIDTH-1:0] fire_slot;
  logic [FRAG_PARK_SLOTS-1:0] timeout_hit;

  // LIST LOOKUP
  always_comb begin
    park_set_parked   = '0;
    park_query_parked = 1'b0;
    tail_found        = 1'b0;
    tail_slot         = '0;
    for (int unsigned slot = 0; slot < FRAG_PARK_SLOTS; slot++) begin
      slot_live[slot] = slot_q[slot].valid && !slot_q[slot].dead;
      slot_tail[slot] = slot_live[slot] && !slot_q[slot].has_next;
      if (slot_live[slot] && (entry_q[slot][FRAG_INDEX_WIDTH-1:FRAG_WAY_WIDTH] == decide_set_d)) begin
        park_set_parked[entry_q[slot][FRAG_WAY_WIDTH-1:0]] = 1'b1;
      end
      if (slot_live[slot] && (entry_q[slot] == query_entry)) begin
        park_query_parked = 1'b1;
      end
      if (slot_tail[slot] && (entry_q[slot] == decide_park_entry_d)) begin
        tail_found = 1'b1;
        tail_slot  = FRAG_SLOT_WIDTH'(slot);
      end
    end
  end

  assign park_full = used_q == FRAG_SLOT_COUNT_WIDTH'(FRAG_PARK_SLOTS);

  always_comb begin
    free_slot = '0;
    for (int slot = FRAG_PARK_SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_q[slot].valid) begin
        free_slot = FRAG_SLOT_WIDTH'(slot);
      end
    end
  end

  // PICK
  // A slot leaves once it heads its list and its series result is known or its series timed
  // out. Slots of a timed-out series need no RAM read, so they go even when the RAM is busy.
  assign out_space = ({1'b0, out_count_q} + {2'b00, stage_valid_q} - {2'b00, out_fire}) < 3'(OutDepth);

  always_comb begin
    for (int unsigned slot = 0; slot < FRAG_PARK_SLOTS; slot++) begin
      candidate[slot] = slot_q[slot].valid && slot_q[slot].head && !slot_q[slot].picked
          && (slot_q[slot].dead || table_result_known[entry_q[slot][IndexWidth-1:0]]);
    end
  end

  // The search starts after the last pick and wraps, so that a slot waits for at most one
  // pick of every other slot under a steady stream of releases. The first candidate and the
  // first timed-out candidate are both found from flops, and the free read port only chooses
  // between them. The RAM address is that of the first candidate, because only it reads, and
  // so it does not wait for the port arbitration.
  always_comb begin
    for (int unsigned slot = 0; slot < FRAG_PARK_SLOTS; slot++) begin
      above_start[slot] = FRAG_SLOT_WIDTH'(slot) >= pick_start_q;
      candidate_dead[slot] = candidate[slot] && slot_q[slot].dead;
      candidate_live[slot] = candidate[slot] && !slot_q[slot].dead;
    end
  end

  always_comb begin
    lowest_candidate     = '0;
    next_candidate       = '0;
    next_candidate_found = 1'b0;
    lowest_dead          = '0;
    next_dead            = '0;
    next_dead_found      = 1'b0;
    for (int slot = FRAG_PARK_SLOTS - 1; slot >= 0; slot--) begin
      if (candidate[slot]) begin
        lowest_candidate = FRAG_SLOT_WIDTH'(slot);
      end
      if (candidate[slot] && above_start[slot]) begin
        next_candidate       = FRAG_SLOT_WIDTH'(slot);
        next_candidate_found = 1'b1;
      end
      if (candidate_dead[slot]) begin
        lowest_dead = FRAG_SLOT_WIDTH'(slot);
      end
      if (candidate_dead[slot] && above_start[slot]) begin
        next_dead       = FRAG_SLOT_WIDTH'(slot);
        next_dead_found = 1'b1;
      end
    end
  end

  assign any_candidate = candidate != '0;
  assign any_dead = candidate_dead != '0;
  assign any_live = candidate_live != '0;
  assign candidate_slot = next_candidate_found ? next_candidate : lowest_candidate;
  assign dead_slot = next_dead_found ? next_dead : lowest_dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_start_q <= '0;
    end else if (pick) begin
      pick_start_q <= pick_slot + 1'b1;
    end
  end

  assign candidate_reads = any_candidate && !slot_q[candidate_slot].dead;
  assign park_release_wants = any_live && out_space;

  assign pick = out_space && (release_port_free ? any_candidate : any_dead);
  assign pick_slot = release_port_free ? candidate_slot : dead_slot;
  assign park_result_read = out_space && release_port_free && candidate_reads;
  assign park_result_index = entry_q[candidate_slot];

  assign pick_dead = release_port_free ? slot_q[candidate_slot].dead : 1'b1;
  assign pick_has_next = release_port_free ? slot_q[candidate_slot].has_next
      : slot_q[dead_slot].has_next;
  assign pick_next = release_port_free ? next_q[candidate_slot] : next_q[dead_slot];
  assign pick_handle = release_port_free ? handle_q[candidate_slot] : handle_q[dead_slot];

  // SLOTS
  assign fire_slot = out_q[0].slot;

  always_comb begin
    for (int unsigned slot = 0; slot < FRAG_PARK_SLOTS; slot++) begin
      timeout_hit[slot] = flush
          || (decide_timeout_d && (entry_q[slot][FRAG_INDEX_WIDTH-1:FRAG_WAY_WIDTH] == decide_set_d)
              && decide_timeout_ways_d[entry_q[slot][FRAG_WAY_WIDTH-1:0]])
          || (sweep_timeout && (entry_q[slot][FRAG_INDEX_WIDTH-1:FRAG_WAY_WIDTH] == sweep_timeout_set)
              && sweep_timeout_ways[entry_q[slot][FRAG_WAY_WIDTH-1:0]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < FRAG_PARK_SLOTS; slot++) begin
        slot_q[slot].valid    <= 1'b0;
        slot_q[slot].head     <= 1'b0;
        slot_q[slot].picked   <= 1'b0;
        slot_q[slot].dead     <= 1'b0;
        slot_q[slot].has_next <= 1'b0;
      end
    end else begin
      for (int unsigned slot = 0; slot < FRAG_PARK_SLOTS; slot++) begin
        if (timeout_hit[slot] && slot_q[slot].valid) begin
          slot_q[slot].dead <= 1'b1;
        end
      end
      if (pick) begin
        slot_q[pick_slot].picked <= 1'b1;
        if (pick_has_next) begin
          slot_q[pick_next].head <= 1'b1;
        end
      end
      if (out_fire) begin
        slot_q[fire_slot].valid <= 1'b0;
      end
      // A fragment parks behind the tail of its series. It heads the list at once when the
      // tail is already picked, because nothing would promote it later.
      if (decide_park_d) begin
        slot_q[free_slot].valid <= 1'b1;
        slot_q[free_slot].head     <= decide_park_new_d || !tail_found || slot_q[tail_slot].picked
            || (pick && (pick_slot == tail_slot));
        slot_q[free_slot].picked <= 1'b0;
        slot_q[free_slot].dead <= 1'b0;
        slot_q[free_slot].has_next <= 1'b0;
        if (!decide_park_new_d && tail_found) begin
          slot_q[tail_slot].has_next <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_park_d) begin
      entry_q[free_slot]  <= decide_park_entry_d;
      handle_q[free_slot] <= decide_park_handle_d;
      if (!decide_park_new_d && tail_found) begin
        next_q[tail_slot] <= free_slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (decide_park_d || out_fire) begin
      used_q <= used_q + {{FRAG_SLOT_WIDTH{1'b0}}, decide_park_d}
          - {{FRAG_SLOT_WIDTH{1'b0}}, out_fire};
    end
  end

  // RELEASE STAGE
  // The RAM data of a pick arrives one cycle later and goes straight into the output FIFO.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      stage_timeout_q <= pick_dead;
      stage_slot_q    <= pick_slot;
      stage_handle_q  <= pick_handle;
    end
  end

  always_comb begin
    stage_release.slot          = stage_slot_q;
    stage_release.timeout       = stage_timeout_q;
    stage_release.result.handle = stage_handle_q;
    if (stage_timeout_q) begin
      stage_release.result.action    = cfg_exception_action;
      stage_release.result.queue     = '0;
      stage_release.result.exception = EXC_FRAG_TIMEOUT;
    end else if (result_rdata.exception != EXC_NONE) begin
      stage_release.result.action    = cfg_exception_action;
      stage_release.result.queue     = '0;
      stage_release.result.exception = result_rdata.exception;
    end else begin
      stage_release.result.action    = result_rdata.action;
      stage_release.result.queue     = result_rdata.queue;
      stage_release.result.exception = EXC_NONE;
    end
  end

  // OUTPUT FIFO
  assign out_fire = frag_arb_release_valid && arb_frag_release_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else if (stage_valid_q || out_fire) begin
      out_count_q <= out_count_q + {1'b0, stage_valid_q} - {1'b0, out_fire};
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      out_q[0] <= (out_count_q == 2'd2) ? out_q[1] : stage_release;
      if (stage_valid_q) begin
        out_q[1] <= stage_release;
      end
    end else if (stage_valid_q) begin
      out_q[out_count_q[0]] <= stage_release;
    end
  end

  assign frag_arb_release_valid = out_count_q != '0;
  assign frag_arb_release_result = out_q[0].result;

  // The series may be freed when its last live slot leaves, unless D parks behind it now
  assign park_last_left = out_fire && !slot_q[fire_slot].dead && !slot_q[fire_slot].has_next
      && !(decide_park_d && tail_found && (tail_slot == fire_slot));
  assign park_last_entry = entry_q[fire_slot];

  assign park_empty = (used_q == '0);

endmodule
