// Miss tracker with its merge pool, ordered chain release and fill requests.
module cal_miss_tracker
  import cal_pkg::*;
  import cal_tracker_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Only the default action is used.
    // verilator lint_off UNUSEDSIGNAL
    input  cal_cfg_t                              cfg,
    // verilator lint_on UNUSEDSIGNAL
    // allocations and merges at D
    input  logic                                  cache_tracker_alloc_valid_d,
    input  logic          [    MISS_ID_WIDTH-1:0] cache_tracker_alloc_entry_d,
    input  logic          [  CACHE_SET_WIDTH-1:0] cache_tracker_alloc_set_d,
    input  logic          [  CACHE_WAY_WIDTH-1:0] cache_tracker_alloc_way_d,
    input  logic                                  cache_tracker_alloc_epoch_d,
    input  logic          [TRACKER_SEQ_WIDTH-1:0] cache_tracker_alloc_seq_d,
    input  logic                                  cache_tracker_alloc_pred_valid_d,
    input  logic          [    MISS_ID_WIDTH-1:0] cache_tracker_alloc_pred_d,
    input  logic                                  cache_tracker_merge_valid_d,
    input  logic          [    MISS_ID_WIDTH-1:0] cache_tracker_merge_entry_d,
    input  logic          [     HANDLE_WIDTH-1:0] cache_tracker_handle_d,
    input  logic          [      QUEUE_WIDTH-1:0] cache_tracker_queue_d,
    input  logic                                  cache_tracker_tag_valid_d,
    input  cal_frag_tag_t                         cache_tracker_tag_d,
    output logic                                  tracker_cache_entry_avail,
    output logic          [    MISS_ID_WIDTH-1:0] tracker_cache_free_entry,
    output logic          [      POOL_ID_WIDTH:0] tracker_cache_pool_free,
    output logic          [     MISS_ENTRIES-1:0] tracker_cache_entry_drained,
    output cal_rule_ref_t [     MISS_ENTRIES-1:0] tracker_cache_entry_result,
    output logic          [     MISS_ENTRIES-1:0] tracker_cache_entry_epoch,
    // fills
    output logic                                  tracker_cache_fill_valid,
    output logic          [    MISS_ID_WIDTH-1:0] tracker_cache_fill_entry,
    output logic          [  CACHE_SET_WIDTH-1:0] tracker_cache_fill_set,
    output logic          [  CACHE_WAY_WIDTH-1:0] tracker_cache_fill_way,
    output cal_rule_ref_t                         tracker_cache_fill_result,
    output logic                                  tracker_cache_fill_taken_over,
    input  logic                                  cache_tracker_fill_ready,
    input  logic                                  cache_tracker_free_valid,
    input  logic          [    MISS_ID_WIDTH-1:0] cache_tracker_free_entry,
    // search answers
    input  logic                                  search_tracker_resp_valid,
    input  logic          [    MISS_ID_WIDTH-1:0] search_tracker_resp_entry,
    input  cal_rule_ref_t                         search_tracker_resp_result,
    input  logic          [     ACTION_WIDTH-1:0] search_tracker_resp_action,
    // released results
    output logic                                  tracker_arb_valid,
    output cal_result_t                           tracker_arb_result,
    output logic                                  tracker_arb_tag_valid,
    output cal_frag_tag_t                         tracker_arb_tag,
    input  logic                                  arb_tracker_ready,
    input  logic          [TRACKER_SEQ_WIDTH-1:0] arb_tracker_pipe_done,
    output logic                                  tracker_empty,
    output logic          [                  1:0] tracker_update_epoch_busy
);

  // ENTRY STATE
  cal_entry_state_e [       MISS_ENTRIES-1:0]                    state_q;
  cal_entry_state_e [       MISS_ENTRIES-1:0]                    state_next;
  logic             [       MISS_ENTRIES-1:0]                    state_enable;
  cal_entry_info_t  [       MISS_ENTRIES-1:0]                    info_q;
  logic             [       MISS_ENTRIES-1:0]                    ordered_q;
  logic             [       MISS_ENTRIES-1:0][  POOL_ID_WIDTH:0] chain_count_q;
  logic             [       MISS_ENTRIES-1:0]                    chain_valid;
  logic             [       MISS_ENTRIES-1:0]                    chain_single;
  logic             [       MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] head_q;
  logic             [       MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] tail_q;
  logic             [       MISS_ENTRIES-1:0]                    pred_valid_q;
  logic             [       MISS_ENTRIES-1:0][MISS_ID_WIDTH-1:0] pred_q;
  logic             [       MISS_ENTRIES-1:0]                    taken_over_q;

  logic             [       MISS_ENTRIES-1:0]                    drained;
  logic             [       MISS_ENTRIES-1:0]                    alloc_bit;
  logic             [       MISS_ENTRIES-1:0]                    merge_bit;
  logic             [       MISS_ENTRIES-1:0]                    answer_bit;
  logic             [       MISS_ENTRIES-1:0]                    free_bit;
  logic             [       MISS_ENTRIES-1:0]                    takeover_bit;
  logic             [       MISS_ENTRIES-1:0]                    drain_now;

  // Release
  logic             [       MISS_ENTRIES-1:0]                    releasable;
  logic             [       MISS_ENTRIES-1:0]                    release_request;
  logic                                                          release_enable;
  logic                                                          release_load;
  logic                                                          pick_valid;
  logic             [       MISS_ENTRIES-1:0]                    pick_grant;
  logic             [      MISS_ID_WIDTH-1:0]                    pick_entry;
  logic                                                          release_valid_q;
  logic             [       MISS_ENTRIES-1:0]                    release_grant_q;
  logic             [      MISS_ID_WIDTH-1:0]                    release_entry_q;
  logic                                                          release_fire;
  logic             [       MISS_ENTRIES-1:0]                    release_pop;
  logic             [       MISS_ENTRIES-1:0]                    append_hit;
  logic             [       MISS_ENTRIES-1:0]                    link_behind;
  logic             [      POOL_ID_WIDTH-1:0]                    release_slot;
  logic             [       HANDLE_WIDTH-1:0]                    release_handle;
  logic             [        QUEUE_WIDTH-1:0]                    release_queue;
  logic             [      POOL_ID_WIDTH-1:0]                    release_link;
  logic                                                          release_tag_valid;
  cal_frag_tag_t                                                 release_tag;

  // Append
  logic                                                          append_valid;
  logic             [      MISS_ID_WIDTH-1:0]                    append_entry;
  logic                                                          link_valid;
  logic             [      POOL_ID_WIDTH-1:0]                    pool_free_slot;

  // Fill
  logic             [       MISS_ENTRIES-1:0]                    fill_request;
  logic                                                          fill_load;
  logic                                                          fill_grant_valid;
  logic             [       MISS_ENTRIES-1:0]                    fill_grant;
  logic             [      MISS_ID_WIDTH-1:0]                    fill_pick;
  logic             [       MISS_ENTRIES-1:0]                    fill_taken_bit;

  // Free entry
  logic             [       MISS_ENTRIES-1:0]                    free_request;
  logic                                                          free_enable;
  logic                                                          free_pick_valid;
  // Only the index of the free entry is used.
  // verilator lint_off UNUSEDSIGNAL
  logic             [       MISS_ENTRIES-1:0]                    free_pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic             [      MISS_ID_WIDTH-1:0]                    free_pick_index;

  // Release FIFO
  cal_result_t      [ RELEASE_FIFO_DEPTH-1:0]                    out_q;
  logic             [ RELEASE_FIFO_DEPTH-1:0]                    out_tag_valid_q;
  cal_frag_tag_t    [ RELEASE_FIFO_DEPTH-1:0]                    out_tag_q;
  logic             [RELEASE_COUNT_WIDTH-1:0]                    out_count_q;
  logic             [RELEASE_COUNT_WIDTH-1:0]                    out_count_next;
  logic                                                          out_read_q;
  logic                                                          out_write_q;
  logic                                                          out_push;
  logic                                                          out_pop;
  logic             [       ACTION_WIDTH-1:0]                    release_action;

  // CONFIGURATION
  // The default action is registered at the port, so that no path of the unit starts at the
  // register block. A write reaches the release one cycle after it completes, well before any
  // header accepted after it can have passed D.
  logic             [       ACTION_WIDTH-1:0]                    cfg_default_action_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_default_action_q <= CFG_RESET.default_action;
    end else begin
      cfg_default_action_q <= cfg.default_action;
    end
  end

  // INPUT DECODE
  assign alloc_bit = MISS_ENTRIES'(cache_tracker_alloc_valid_d) << cache_tracker_alloc_entry_d;
  assign merge_bit = MISS_ENTRIES'(cache_tracker_merge_valid_d) << cache_tracker_merge_entry_d;
  assign answer_bit = MISS_ENTRIES'(search_tracker_resp_valid) << search_tracker_resp_entry;
  assign free_bit = MISS_ENTRIES'(cache_tracker_free_valid) << cache_tracker_free_entry;
  assign takeover_bit = MISS_ENTRIES'(cache_tracker_alloc_valid_d
      && cache_tracker_alloc_pred_valid_d) << cache_tracker_alloc_pred_d;
  assign fill_taken_bit = MISS_ENTRIES'(tracker_cache_fill_valid && cache_tracker_fill_ready)
      << tracker_cache_fill_entry;

  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_drained
    assign drained[entry] = (state_q[entry] == ENTRY_FILL_WAIT) || (state_q[entry] == ENTRY_FILL)
        || (state_q[entry] == ENTRY_DONE);
  end

  // RELEASE SELECTION
  // An entry releases once its action is stored, every pipeline result issued before its
  // allocation has reached the port, and its predecessor, if any, has drained.
  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_chain_flags
    assign chain_valid[entry] = chain_count_q[entry] != '0;
    assign chain_single[entry] = chain_count_q[entry] == (POOL_ID_WIDTH + 1)'(1);
    assign releasable[entry]   = (state_q[entry] == ENTRY_RELEASE) && chain_valid[entry]
        && ordered_q[entry] && !pred_valid_q[entry];
  end

  // The grant is registered, so the arbiter and the pool read sit in different cycles. An
  // entry that loses its last packet to the grant now is kept out of the next pick.
  assign release_enable  = out_count_q != RELEASE_COUNT_WIDTH'(RELEASE_FIFO_DEPTH);
  assign release_fire    = release_valid_q && release_enable;
  assign release_pop     = release_fire ? release_grant_q : '0;
  assign release_request = releasable & ~(release_pop & chain_single);
  assign release_load    = !release_valid_q || release_fire;

  cal_tracker_arbiter #(
      .WIDTH(MISS_ENTRIES)
  ) u_release_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (release_request),
      .accept     (release_load),
      .grant_valid(pick_valid),
      .grant      (pick_grant),
      .grant_index(pick_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_grant_q <= '0;
      release_entry_q <= '0;
    end else if (release_load) begin
      release_valid_q <= pick_valid;
      release_grant_q <= pick_grant;
      release_entry_q <= pick_entry;
    end
  end

  assign release_slot = head_q[release_entry_q];

  // MERGE POOL
  assign append_valid = cache_tracker_alloc_valid_d || cache_tracker_merge_valid_d;
  assign append_entry = cache_tracker_alloc_valid_d ? cache_tracker_alloc_entry_d
      : cache_tracker_merge_entry_d;

  // A merge links behind the tail unless the chain is empty or loses its last slot now.
  assign append_hit = MISS_ENTRIES'(append_valid) << append_entry;
  assign link_behind = chain_valid & ~(release_pop & chain_single);
  assign link_valid = cache_tracker_merge_valid_d && link_behind[cache_tracker_merge_entry_d];

  cal_tracker_pool u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .append_valid     (append_valid),
      .append_handle    (cache_tracker_handle_d),
      .append_queue     (cache_tracker_queue_d),
      .append_tag_valid (cache_tracker_tag_valid_d),
      .append_tag       (cache_tracker_tag_d),
      .link_valid       (link_valid),
      .link_slot        (tail_q[cache_tracker_merge_entry_d]),
      .pool_free_slot   (pool_free_slot),
      .pool_free_count  (tracker_cache_pool_free),
      .release_valid    (release_fire),
      .release_slot     (release_slot),
      .release_handle   (release_handle),
      .release_queue    (release_queue),
      .release_tag_valid(release_tag_valid),
      .release_tag      (release_tag),
      .release_link     (release_link)
  );

  // CHAINS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_count_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (append_hit[entry] || release_pop[entry]) begin
          chain_count_q[entry] <= chain_count_q[entry] + (POOL_ID_WIDTH + 1)'(append_hit[entry])
              - (POOL_ID_WIDTH + 1)'(release_pop[entry]);
        end
        if (append_hit[entry] && !link_behind[entry]) begin
          head_q[entry] <= pool_free_slot;
        end else if (release_pop[entry]) begin
          head_q[entry] <= release_link;
        end
        if (append_hit[entry]) begin
          tail_q[entry] <= pool_free_slot;
        end
      end
    end
  end

  // ENTRY LIFE
  // The fill is requested in a cycle where the chain is empty and no merge joins it, and from
  // the next cycle D treats the way as a hit on the stored result.
  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_drain_now
    assign drain_now[entry] = (state_q[entry] == ENTRY_RELEASE) && !chain_valid[entry]
        && !merge_bit[entry];
  end

  always_comb begin
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      state_next[entry]   = state_q[entry];
      state_enable[entry] = 1'b0;
      unique case (state_q[entry])
        ENTRY_FREE: begin
          state_next[entry]   = ENTRY_SEARCH;
          state_enable[entry] = alloc_bit[entry];
        end
        ENTRY_SEARCH: begin
          state_next[entry]   = ENTRY_RELEASE;
          state_enable[entry] = answer_bit[entry];
        end
        ENTRY_RELEASE: begin
          state_next[entry]   = ENTRY_FILL_WAIT;
          state_enable[entry] = drain_now[entry];
        end
        ENTRY_FILL_WAIT: begin
          state_next[entry]   = ENTRY_FILL;
          state_enable[entry] = fill_load && fill_grant[entry];
        end
        ENTRY_FILL: begin
          state_next[entry]   = ENTRY_DONE;
          state_enable[entry] = fill_taken_bit[entry];
        end
        ENTRY_DONE: begin
          state_next[entry]   = ENTRY_FREE;
          state_enable[entry] = free_bit[entry];
        end
        default: begin
          state_next[entry]   = ENTRY_FREE;
          state_enable[entry] = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        state_q[entry] <= ENTRY_FREE;
      end
    end else begin
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (state_enable[entry]) begin
          state_q[entry] <= state_next[entry];
        end
      end
    end
  end

  // Pipeline order
  // A pipeline result of the same flow may still wait in the arbiter when the miss is
  // allocated, so the chain is held until the arbiter has passed every result issued before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ordered_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (alloc_bit[entry]) begin
          ordered_q[entry] <= cache_tracker_alloc_seq_d == arb_tracker_pipe_done;
        end else if (!ordered_q[entry] && (info_q[entry].seq == arb_tracker_pipe_done)) begin
          ordered_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Predecessor and takeover
  // A re-owned way names its old owner. The new entry releases only after the old one has
  // requested its fill, and the old entry's fill is then discarded by the cache. The link also
  // drops if the old owner is already free, so it can never wait on a reused entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_valid_q <= '0;
      pred_q       <= '0;
      taken_over_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (alloc_bit[entry]) begin
          pred_valid_q[entry] <= cache_tracker_alloc_pred_valid_d;
          pred_q[entry]       <= cache_tracker_alloc_pred_d;
          taken_over_q[entry] <= 1'b0;
        end else begin
          if (pred_valid_q[entry] && (drained[pred_q[entry]]
              || (state_q[pred_q[entry]] == ENTRY_FREE))) begin
            pred_valid_q[entry] <= 1'b0;
          end
          if (takeover_bit[entry]) begin
            taken_over_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Entry fields
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      if (alloc_bit[entry]) begin
        info_q[entry].set   <= cache_tracker_alloc_set_d;
        info_q[entry].way   <= cache_tracker_alloc_way_d;
        info_q[entry].epoch <= cache_tracker_alloc_epoch_d;
        info_q[entry].seq   <= cache_tracker_alloc_seq_d;
      end
      if (answer_bit[entry]) begin
        info_q[entry].result <= search_tracker_resp_result;
        info_q[entry].action <= search_tracker_resp_action;
      end
    end
  end

  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_entry_outputs
    assign tracker_cache_entry_result[entry] = info_q[entry].result;
    assign tracker_cache_entry_epoch[entry]  = info_q[entry].epoch;
  end

  assign tracker_cache_entry_drained   = drained;

  // The owner may be taken over while its fill waits, so the flag is read live.
  assign tracker_cache_fill_taken_over = taken_over_q[tracker_cache_fill_entry];

  // Entries of each epoch whose fill is not yet written, dropped or discarded
  always_comb begin
    tracker_update_epoch_busy = '0;
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      if ((state_q[entry] != ENTRY_FREE) && (state_q[entry] != ENTRY_DONE)) begin
        tracker_update_epoch_busy[info_q[entry].epoch] = 1'b1;
      end
    end
  end

  // FILL REQUESTS
  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_fill_request
    assign fill_request[entry] = state_q[entry] == ENTRY_FILL_WAIT;
  end

  assign fill_load = !tracker_cache_fill_valid || cache_tracker_fill_ready;

  cal_tracker_arbiter #(
      .WIDTH(MISS_ENTRIES)
  ) u_fill_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fill_request),
      .accept     (fill_load),
      .grant_valid(fill_grant_valid),
      .grant      (fill_grant),
      .grant_index(fill_pick)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_cache_fill_valid <= 1'b0;
    end else if (fill_load) begin
      tracker_cache_fill_valid <= fill_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_load && fill_grant_valid) begin
      tracker_cache_fill_entry  <= fill_pick;
      tracker_cache_fill_set    <= info_q[fill_pick].set;
      tracker_cache_fill_way    <= info_q[fill_pick].way;
      tracker_cache_fill_result <= info_q[fill_pick].result;
    end
  end

  // FREE ENTRY
  // As for pool slots, the next entry comes from registered state, and the alloc from D only
  // selects it. An entry freed now is offered from the cycle after next.
  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_free_request
    assign free_request[entry] = (state_q[entry] == ENTRY_FREE) && !(tracker_cache_entry_avail
        && (tracker_cache_free_entry == MISS_ID_WIDTH'(entry)));
  end

  assign free_enable = cache_tracker_alloc_valid_d || !tracker_cache_entry_avail;

  cal_tracker_pick #(
      .WIDTH(MISS_ENTRIES)
  ) u_free_pick (
      .request   (free_request),
      .pick_valid(free_pick_valid),
      .pick_grant(free_pick_grant),
      .pick_index(free_pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_cache_entry_avail <= 1'b1;
      tracker_cache_free_entry  <= '0;
    end else if (free_enable) begin
      tracker_cache_entry_avail <= free_pick_valid;
      tracker_cache_free_entry  <= free_pick_index;
    end
  end

  // RELEASE FIFO
  assign out_push = release_fire;
  assign out_pop = tracker_arb_valid && arb_tracker_ready;
  assign out_count_next = out_count_q + RELEASE_COUNT_WIDTH'(out_push)
      - RELEASE_COUNT_WIDTH'(out_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
      out_read_q  <= 1'b0;
      out_write_q <= 1'b0;
    end else begin
      if (out_push || out_pop) begin
        out_count_q <= out_count_next;
      end
      if (out_pop) begin
        out_read_q <= !out_read_q;
      end
      if (out_push) begin
        out_write_q <= !out_write_q;
      end
    end
  end

  // A no-match entry takes the default action as each header leaves the chain, not when the
  // search answers, because a flow that keeps merging holds its entry for any length of time.
  assign release_action = info_q[release_entry_q].result.no_match ? cfg_default_action_q
      : info_q[release_entry_q].action;

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_q[out_write_q].handle    <= release_handle;
      out_q[out_write_q].action    <= release_action;
      out_q[out_write_q].queue     <= release_queue;
      out_q[out_write_q].exception <= EXC_NONE;
      out_tag_valid_q[out_write_q] <= release_tag_valid;
      out_tag_q[out_write_q]       <= release_tag;
    end
  end

  assign tracker_arb_valid = out_count_q != '0;
  assign tracker_arb_result = out_q[out_read_q];
  assign tracker_arb_tag_valid = out_tag_valid_q[out_read_q];
  assign tracker_arb_tag = out_tag_q[out_read_q];

  // EMPTY
  always_comb begin
    tracker_empty = out_count_q == '0;
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      if (state_q[entry] != ENTRY_FREE) begin
        tracker_empty = 1'b0;
      end
    end
  end

endmodule
