// Interleaved rule searches: request queue, search contexts, group probe pipeline, completion.
module cal_search_probe
  import cal_pkg::*;
  import cal_search_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    // pending rule of the update in flight, seen by searches requested after the update point
    input  logic                                                       patch_valid,
    input  logic                                                       patch_insert,
    input  cal_store_slot_t                                            patch_slot,
    input  logic                                                       current_epoch,
    // requests from the decision stage
    input  logic                                                       req_valid,
    input  logic            [   MISS_ID_WIDTH-1:0]                     req_entry,
    input  logic                                                       req_epoch,
    input  logic                                                       req_generation,
    // group table, in rank order (rank 0 holds the highest bound)
    input  logic            [      NUM_GROUPS-1:0][   GROUP_WIDTH-1:0] group_order,
    input  logic            [      NUM_GROUPS-1:0][   GROUP_WIDTH-1:0] group_rank,
    input  logic            [      NUM_GROUPS-1:0][PRIORITY_WIDTH-1:0] group_ranked_bound,
    input  logic            [      NUM_GROUPS-1:0]                     group_ranked_nonempty,
    input  logic                                                       group_move,
    input  logic            [     GROUP_WIDTH-1:0]                     group_move_from,
    input  logic            [     GROUP_WIDTH-1:0]                     group_move_to,
    input  logic                                                       issue_hold,
    // key and mask register files
    output logic                                                       key_read,
    output logic            [   MISS_ID_WIDTH-1:0]                     key_read_entry,
    input  cal_key_t                                                   key_rdata,
    output logic                                                       mask_read,
    output logic            [     GROUP_WIDTH-1:0]                     mask_read_group,
    input  cal_key_t                                                   mask_rdata,
    // rule store banks
    output logic                                                       bank_read,
    output logic            [ STORE_ROW_WIDTH-1:0]                     bank_row_a,
    output logic            [ STORE_ROW_WIDTH-1:0]                     bank_row_b,
    input  cal_store_row_t  [     STORE_BANKS-1:0]                     bank_rdata,
    // action RAM
    output logic                                                       act_request,
    output logic            [RULE_INDEX_WIDTH-1:0]                     act_index,
    input  logic                                                       act_grant,
    input  logic            [    ACTION_WIDTH-1:0]                     act_action,
    // responses
    output logic                                                       resp_valid,
    output logic            [   MISS_ID_WIDTH-1:0]                     resp_entry,
    output cal_rule_ref_t                                              resp_result,
    output logic            [    ACTION_WIDTH-1:0]                     resp_action,
    output logic                                                       event_probe,
    output logic                                                       idle,
    output logic            [                 1:0]                     epoch_busy,
    output logic            [                 1:0]                     generation_busy
);

  localparam int unsigned QueueDepth = MISS_ENTRIES;
  localparam int unsigned QueuePointerWidth = MISS_ID_WIDTH;

  typedef struct packed {
    logic                     generation;
    logic                     epoch;
    logic [MISS_ID_WIDTH-1:0] entry;
  } request_t;

  // REQUEST QUEUE
  // One entry per miss tracker entry, so the queue never overflows.
  request_t queue_q[QueueDepth];
  logic [QueuePointerWidth-1:0] queue_head_q;
  logic [QueuePointerWidth-1:0] queue_tail_q;
  logic [QueuePointerWidth:0] queue_count_q;
  logic queue_pop;
  request_t queue_front;

  // SEARCH CONTEXTS
  logic [SEARCH_CONTEXTS-1:0] ctx_active_q;
  request_t [SEARCH_CONTEXTS-1:0] ctx_request_q;
  logic [SEARCH_CONTEXTS-1:0][NUM_GROUPS-1:0] ctx_remaining_q;
  logic [SEARCH_CONTEXTS-1:0] ctx_found_q;
  logic [SEARCH_CONTEXTS-1:0][PRIORITY_WIDTH-1:0] ctx_priority_q;
  logic [SEARCH_CONTEXTS-1:0][RULE_INDEX_WIDTH-1:0] ctx_index_q;
  logic [SEARCH_CONTEXTS-1:0][PROBE_INFLIGHT_WIDTH-1:0] ctx_inflight_q;

  logic [SEARCH_CONTEXTS-1:0] ctx_patched;
  logic [SEARCH_CONTEXTS-1:0] ctx_work;
  logic [SEARCH_CONTEXTS-1:0] ctx_done;
  logic [SEARCH_CONTEXTS-1:0][GROUP_WIDTH-1:0] ctx_next_rank;
  logic [SEARCH_CONTEXTS-1:0][GROUP_WIDTH-1:0] ctx_next_group;

  // SCHEDULE
  logic [SEARCH_CONTEXTS-1:0][1:0][GROUP_WIDTH-1:0] plan_rank;
  logic [SEARCH_CONTEXTS-1:0][1:0][GROUP_WIDTH-1:0] plan_group;
  logic [SEARCH_CONTEXTS-1:0][1:0] plan_work;
  logic [SEARCH_CONTEXTS-1:0] plan_done;
  logic [SEARCH_CONTEXTS-1:0][1:0][GROUP_WIDTH-1:0] sched_rank_q;
  logic [SEARCH_CONTEXTS-1:0][1:0][GROUP_WIDTH-1:0] sched_group_q;
  logic [SEARCH_CONTEXTS-1:0][1:0] sched_work_q;
  logic [SEARCH_CONTEXTS-1:0] sched_second_q;
  logic [SEARCH_CONTEXTS-1:0] sched_done_q;
  logic [GROUP_WIDTH-1:0] patch_rank;
  logic [NUM_GROUPS-1:0] alloc_groups;

  logic alloc_valid;
  logic [SEARCH_CONTEXT_WIDTH-1:0] alloc_ctx;
  logic issue_valid;
  logic [SEARCH_CONTEXT_WIDTH-1:0] issue_ctx;
  logic [SEARCH_CONTEXT_WIDTH-1:0] rr_pointer_q;
  logic [SEARCH_CONTEXT_WIDTH-1:0] complete_pointer_q;
  logic complete_take;
  logic [SEARCH_CONTEXT_WIDTH-1:0] complete_ctx;

  // PROBE RESULT
  logic p3_valid;
  logic [SEARCH_CONTEXT_WIDTH-1:0] p3_ctx;
  logic p3_hit;
  logic [PRIORITY_WIDTH-1:0] p3_priority;
  logic [RULE_INDEX_WIDTH-1:0] p3_index;
  logic p3_better;

  // COMPLETION
  logic done_valid_q;
  request_t done_request_q;
  logic done_found_q;
  logic [RULE_INDEX_WIDTH-1:0] done_index_q;
  logic done_leave;
  logic read_valid_q;
  request_t read_request_q;
  logic [RULE_INDEX_WIDTH-1:0] read_index_q;
  logic resp_valid_q;
  request_t resp_request_q;
  cal_rule_ref_t resp_result_q;
  logic [ACTION_WIDTH-1:0] resp_action_q;

  logic [1:0][SEARCH_COUNT_WIDTH-1:0] epoch_count_q;
  logic [1:0][SEARCH_COUNT_WIDTH-1:0] generation_count_q;

  // REQUEST QUEUE
  assign queue_front = queue_q[queue_head_q];
  assign queue_pop   = alloc_valid;

  always_ff @(posedge clk) begin
    if (req_valid) begin
      queue_q[queue_tail_q] <= '{generation: req_generation, epoch: req_epoch, entry: req_entry};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (req_valid) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      if (req_valid != queue_pop) begin
        queue_count_q <= req_valid ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
    end
  end

  // CONTEXT SCHEDULE
  // A context keeps its unprobed groups as a vector in rank order, which moves with the group
  // order. It probes them from rank 0 down and stops once its best match outranks the next
  // bound. An equal bound is still probed because a rule of equal priority and lower index
  // would win. Every cycle plans the first two ranks of each context for the next cycle, and
  // a context that issues takes the second one in the cycle after, so the issue cycle only
  // arbitrates between registered requests. Completion is planned the same way. A plan may
  // lag a result by one cycle, which can cost a needless probe and never skips a group.
  assign patch_rank = group_rank[patch_slot.group];

  always_comb begin
    for (int unsigned ctx = 0; ctx < SEARCH_CONTEXTS; ctx++) begin
      logic [NUM_GROUPS-1:0] rest;
      logic [GROUP_WIDTH:0] first;
      logic [GROUP_WIDTH:0] second;
      logic [1:0] stop;
      logic patch_pending;
      first = first_one(ctx_remaining_q[ctx]);
      rest = ctx_remaining_q[ctx];
      rest[first[GROUP_WIDTH-1:0]] = 1'b0;
      second = first_one(rest);
      plan_rank[ctx][0] = first[GROUP_WIDTH-1:0];
      plan_rank[ctx][1] = second[GROUP_WIDTH-1:0];
      plan_group[ctx][0] = group_order[plan_rank[ctx][0]];
      plan_group[ctx][1] = group_order[plan_rank[ctx][1]];

      ctx_patched[ctx] = patch_valid && (ctx_request_q[ctx].epoch == current_epoch);
      patch_pending = ctx_patched[ctx] && patch_insert && ctx_remaining_q[ctx][patch_rank] &&
          (patch_slot.priority_level >= ctx_priority_q[ctx]);
      for (int unsigned choice = 0; choice < 2; choice++) begin
        stop[choice] = ctx_found_q[ctx] && !patch_pending &&
            (ctx_priority_q[ctx] > group_ranked_bound[plan_rank[ctx][choice]]);
      end
      plan_work[ctx][0] = ctx_active_q[ctx] && first[GROUP_WIDTH] && !stop[0];
      plan_work[ctx][1] = ctx_active_q[ctx] && second[GROUP_WIDTH] && !stop[1];
      plan_done[ctx] = ctx_active_q[ctx] && (ctx_inflight_q[ctx] == '0) &&
          (!first[GROUP_WIDTH] || stop[0]);
    end
  end

  // A plan made in the cycle of a group move uses the old ranks, so it is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_rank_q   <= '0;
      sched_group_q  <= '0;
      sched_work_q   <= '0;
      sched_second_q <= '0;
      sched_done_q   <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < SEARCH_CONTEXTS; ctx++) begin
        logic changing;
        logic issuing;
        changing = group_move || (alloc_valid && (alloc_ctx == SEARCH_CONTEXT_WIDTH'(ctx))) ||
            (complete_take && (complete_ctx == SEARCH_CONTEXT_WIDTH'(ctx)));
        issuing = issue_valid && (issue_ctx == SEARCH_CONTEXT_WIDTH'(ctx));
        sched_rank_q[ctx]   <= plan_rank[ctx];
        sched_group_q[ctx]  <= plan_group[ctx];
        sched_work_q[ctx]   <= changing ? 2'b00 : plan_work[ctx];
        sched_second_q[ctx] <= issuing;
        sched_done_q[ctx]   <= plan_done[ctx] && !changing && !issuing;
      end
    end
  end

  always_comb begin
    for (int unsigned ctx = 0; ctx < SEARCH_CONTEXTS; ctx++) begin
      ctx_done[ctx]       = sched_done_q[ctx];
      ctx_work[ctx]       = sched_work_q[ctx][sched_second_q[ctx]];
      ctx_next_rank[ctx]  = sched_rank_q[ctx][sched_second_q[ctx]];
      ctx_next_group[ctx] = sched_group_q[ctx][sched_second_q[ctx]];
    end
  end

  // ARBITRATION
  // Issue and completion go round robin, so that no context is passed over while the probe
  // slot or the action RAM is scarce. Allocation takes the lowest free context. A plan never
  // asks for both an issue and a completion of one context, so the two never meet.
  function automatic logic [SEARCH_CONTEXT_WIDTH:0] pick_round_robin(
      logic [SEARCH_CONTEXTS-1:0] requests, logic [SEARCH_CONTEXT_WIDTH-1:0] pointer);
    logic [2*SEARCH_CONTEXTS-1:0] doubled;
    logic [NUM_GROUPS-1:0] rotated;
    logic [GROUP_WIDTH:0] first;
    doubled = {requests, requests};
    rotated = NUM_GROUPS'(doubled[{1'b0, pointer}+:SEARCH_CONTEXTS]);
    first   = first_one(rotated);
    return {first[GROUP_WIDTH], first[SEARCH_CONTEXT_WIDTH-1:0] + pointer};
  endfunction

  always_comb begin
    logic [SEARCH_CONTEXT_WIDTH:0] issue_pick;
    logic [SEARCH_CONTEXT_WIDTH:0] complete_pick;
    logic [GROUP_WIDTH:0] free_pick;
    logic [SEARCH_CONTEXTS-1:0] free_contexts;

    issue_pick = pick_round_robin(ctx_work, rr_pointer_q);
    issue_ctx = issue_pick[SEARCH_CONTEXT_WIDTH-1:0];
    issue_valid = issue_pick[SEARCH_CONTEXT_WIDTH] && !issue_hold;

    complete_pick = pick_round_robin(ctx_done, complete_pointer_q);
    complete_ctx = complete_pick[SEARCH_CONTEXT_WIDTH-1:0];
    complete_take = complete_pick[SEARCH_CONTEXT_WIDTH] && !done_valid_q;

    free_contexts = ~ctx_active_q;
    free_pick = first_one(NUM_GROUPS'(free_contexts));
    alloc_ctx = free_pick[SEARCH_CONTEXT_WIDTH-1:0];
    alloc_valid = free_pick[GROUP_WIDTH] && (queue_count_q != '0);
  end

  // A search requested after the update point also probes the group of a pending insert,
  // which can still be empty.
  always_comb begin
    alloc_groups = group_ranked_nonempty;
    if (patch_valid && patch_insert && (queue_front.epoch == current_epoch)) begin
      alloc_groups[patch_rank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_pointer_q <= '0;
    end else if (issue_valid) begin
      rr_pointer_q <= issue_ctx + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_pointer_q <= '0;
    end else if (complete_take) begin
      complete_pointer_q <= complete_ctx + 1'b1;
    end
  end

  // CONTEXT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active_q    <= '0;
      ctx_request_q   <= '0;
      ctx_remaining_q <= '0;
      ctx_found_q     <= '0;
      ctx_priority_q  <= '0;
      ctx_index_q     <= '0;
      ctx_inflight_q  <= '0;
    end else begin
      for (int unsigned ctx = 0; ctx < SEARCH_CONTEXTS; ctx++) begin
        logic issue_here;
        logic apply_here;
        logic [NUM_GROUPS-1:0] remaining;
        issue_here = issue_valid && (issue_ctx == SEARCH_CONTEXT_WIDTH'(ctx));
        apply_here = p3_valid && (p3_ctx == SEARCH_CONTEXT_WIDTH'(ctx));

        if (alloc_valid && (alloc_ctx == SEARCH_CONTEXT_WIDTH'(ctx))) begin
          ctx_active_q[ctx]  <= 1'b1;
          ctx_request_q[ctx] <= queue_front;
          ctx_found_q[ctx]   <= 1'b0;
          remaining = alloc_groups;
        end else begin
          if (complete_take && (complete_ctx == SEARCH_CONTEXT_WIDTH'(ctx))) begin
            ctx_active_q[ctx] <= 1'b0;
          end
          remaining = ctx_remaining_q[ctx];
          if (issue_here) begin
            remaining[ctx_next_rank[ctx]] = 1'b0;
          end
        end
        if (group_move) begin
          remaining = move_rank(remaining, group_move_from, group_move_to);
        end
        ctx_remaining_q[ctx] <= remaining;

        if (issue_here != apply_here) begin
          ctx_inflight_q[ctx] <= issue_here ? ctx_inflight_q[ctx] + 1'b1 :
              ctx_inflight_q[ctx] - 1'b1;
        end

        if (apply_here && p3_better) begin
          ctx_found_q[ctx]    <= 1'b1;
          ctx_priority_q[ctx] <= p3_priority;
          ctx_index_q[ctx]    <= p3_index;
        end
      end
    end
  end

  // ISSUE
  assign key_read        = issue_valid;
  assign key_read_entry  = ctx_request_q[issue_ctx].entry;
  assign mask_read       = issue_valid;
  assign mask_read_group = ctx_next_group[issue_ctx];
  assign event_probe     = issue_valid;

  // PROBE DATA PATH
  cal_search_match u_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .patch_insert   (patch_insert),
      .patch_slot     (patch_slot),
      .ctx_patched    (ctx_patched),
      .issue_valid    (issue_valid),
      .issue_ctx      (issue_ctx),
      .issue_group    (mask_read_group),
      .key_rdata      (key_rdata),
      .mask_rdata     (mask_rdata),
      .bank_read      (bank_read),
      .bank_row_a     (bank_row_a),
      .bank_row_b     (bank_row_b),
      .bank_rdata     (bank_rdata),
      .result_valid   (p3_valid),
      .result_ctx     (p3_ctx),
      .result_hit     (p3_hit),
      .result_priority(p3_priority),
      .result_index   (p3_index)
  );

  // APPLY
  always_comb begin
    p3_better = p3_hit;
    if (ctx_found_q[p3_ctx]) begin
      if (p3_priority < ctx_priority_q[p3_ctx]) begin
        p3_better = 1'b0;
      end else if ((p3_priority == ctx_priority_q[p3_ctx]) &&
                   (p3_index >= ctx_index_q[p3_ctx])) begin
        p3_better = 1'b0;
      end
    end
  end

  // COMPLETION
  // A finished search with a match reads the action RAM once in a cycle the decision stage
  // leaves free. A search without a match answers at once with the default action. The
  // completion stage takes a new search only when empty, so the late action RAM grant does
  // not reach the context state.
  assign act_request = done_valid_q && done_found_q;
  assign act_index   = done_index_q;
  assign done_leave  = done_valid_q && (done_found_q ? act_grant : !read_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
      resp_valid_q <= 1'b0;
    end else begin
      if (complete_take) begin
        done_valid_q <= 1'b1;
      end else if (done_leave) begin
        done_valid_q <= 1'b0;
      end
      read_valid_q <= done_valid_q && done_found_q && act_grant;
      resp_valid_q <= read_valid_q || (done_leave && !done_found_q);
    end
  end

  always_ff @(posedge clk) begin
    if (complete_take) begin
      done_request_q <= ctx_request_q[complete_ctx];
      done_found_q   <= ctx_found_q[complete_ctx];
      done_index_q   <= ctx_index_q[complete_ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (act_request && act_grant) begin
      read_request_q <= done_request_q;
      read_index_q   <= done_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      resp_request_q <= read_request_q;
      resp_result_q  <= '{no_match: 1'b0, index: read_index_q};
      resp_action_q  <= act_action;
    end else if (done_leave && !done_found_q) begin
      resp_request_q <= done_request_q;
      resp_result_q  <= '{no_match: 1'b1, index: '0};
      resp_action_q  <= '0;
    end
  end

  assign resp_valid  = resp_valid_q;
  assign resp_entry  = resp_request_q.entry;
  assign resp_result = resp_result_q;
  assign resp_action = resp_action_q;

  // OUTSTANDING COUNTS
  // Searches are counted per request epoch and per store generation from request to response.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_count_q      <= '0;
      generation_count_q <= '0;
    end else begin
      for (int unsigned value = 0; value < 2; value++) begin
        logic epoch_up;
        logic epoch_down;
        logic generation_up;
        logic generation_down;
        epoch_up        = req_valid && (req_epoch == 1'(value));
        epoch_down      = resp_valid_q && (resp_request_q.epoch == 1'(value));
        generation_up   = req_valid && (req_generation == 1'(value));
        generation_down = resp_valid_q && (resp_request_q.generation == 1'(value));
        if (epoch_up != epoch_down) begin
          epoch_count_q[value] <= epoch_up ? epoch_count_q[value] + 1'b1 :
              epoch_count_q[value] - 1'b1;
        end
        if (generation_up != generation_down) begin
          generation_count_q[value] <= generation_up ? generation_count_q[value] + 1'b1 :
              generation_count_q[value] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned value = 0; value < 2; value++) begin
      epoch_busy[value]      = (epoch_count_q[value] != '0);
      generation_busy[value] = (generation_count_q[value] != '0);
    end
  end

  assign idle = (queue_count_q == '0) && !(|ctx_active_q) && !done_valid_q && !read_valid_q &&
      !resp_valid_q;

endmodule
