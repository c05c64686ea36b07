// Bound checks of the miss tracker handshakes, entry life, chains and merge pool.
module cal_miss_tracker_sva
  import cal_pkg::*;
  import cal_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cal_entry_state_e [MISS_ENTRIES-1:0] state_q,
    input logic [MISS_ENTRIES-1:0][POOL_ID_WIDTH:0] chain_count_q,
    input logic [MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] head_q,
    input logic [MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] tail_q,
    input logic [MISS_ENTRIES-1:0] ordered_q,
    input logic [MISS_ENTRIES-1:0] releasable,
    input logic [POOL_SLOTS-1:0] pool_used,
    input cal_pool_slot_t [POOL_SLOTS-1:0] pool_slot,
    input logic [POOL_ID_WIDTH:0] pool_free_count,
    input logic [POOL_ID_WIDTH-1:0] pool_free_slot,
    input logic pool_offer_valid,
    input logic pool_release_q,
    input logic [RELEASE_COUNT_WIDTH-1:0] out_count,
    input logic release_fire,
    input logic [MISS_ID_WIDTH-1:0] release_entry,
    input logic [POOL_ID_WIDTH-1:0] release_slot,
    input logic [HANDLE_WIDTH-1:0] release_handle,
    input logic append_valid,
    input logic [MISS_ID_WIDTH-1:0] append_entry,
    input logic cache_tracker_alloc_valid_d,
    input logic [MISS_ID_WIDTH-1:0] cache_tracker_alloc_entry_d,
    input logic cache_tracker_merge_valid_d,
    input logic [MISS_ID_WIDTH-1:0] cache_tracker_merge_entry_d,
    input logic [HANDLE_WIDTH-1:0] cache_tracker_handle_d,
    input logic tracker_cache_entry_avail,
    input logic [MISS_ID_WIDTH-1:0] tracker_cache_free_entry,
    input logic [MISS_ENTRIES-1:0] tracker_cache_entry_drained,
    input logic tracker_cache_fill_valid,
    input logic [MISS_ID_WIDTH-1:0] tracker_cache_fill_entry,
    input logic [CACHE_SET_WIDTH-1:0] tracker_cache_fill_set,
    input logic [CACHE_WAY_WIDTH-1:0] tracker_cache_fill_way,
    input cal_rule_ref_t tracker_cache_fill_result,
    input logic cache_tracker_fill_ready,
    input logic cache_tracker_free_valid,
    input logic [MISS_ID_WIDTH-1:0] cache_tracker_free_entry,
    input logic search_tracker_resp_valid,
    input logic [MISS_ID_WIDTH-1:0] search_tracker_resp_entry,
    input cal_rule_ref_t search_tracker_resp_result,
    input logic [ACTION_WIDTH-1:0] cfg_default_action,
    input logic tracker_arb_valid,
    input cal_result_t tracker_arb_result,
    input logic arb_tracker_ready,
    input logic tracker_empty
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HANDSHAKES
  tracker_release_held :
  assert property ((tracker_arb_valid && !arb_tracker_ready) |=> (tracker_arb_valid && $stable(
      tracker_arb_result
  )))
  else $error("%m: released result dropped or changed before it was taken");

  tracker_fill_held :
  assert property ((tracker_cache_fill_valid && !cache_tracker_fill_ready) |=>
      (tracker_cache_fill_valid && $stable(
      tracker_cache_fill_entry
  ) && $stable(
      tracker_cache_fill_set
  ) && $stable(
      tracker_cache_fill_way
  ) && $stable(
      tracker_cache_fill_result
  )))
  else $error("%m: fill request dropped or changed before it was taken");

  tracker_release_fifo_bound :
  assert property (out_count <= RELEASE_COUNT_WIDTH'(RELEASE_FIFO_DEPTH))
  else $error("%m: release FIFO overflow");

  tracker_release_fifo_no_push_when_full :
  assert property ((out_count == RELEASE_COUNT_WIDTH'(RELEASE_FIFO_DEPTH)) |-> !release_fire)
  else $error("%m: release into a full FIFO");

  // ENTRY LIFE
  tracker_alloc_takes_offered_entry :
  assert property (cache_tracker_alloc_valid_d |-> (tracker_cache_entry_avail
      && (cache_tracker_alloc_entry_d == tracker_cache_free_entry)
      && (state_q[cache_tracker_alloc_entry_d] == ENTRY_FREE)))
  else $error("%m: allocation of an entry that was not free and offered");

  tracker_one_append_per_cycle :
  assert property (!(cache_tracker_alloc_valid_d && cache_tracker_merge_valid_d))
  else $error("%m: alloc and merge in one cycle");

  tracker_merge_into_collecting_entry :
  assert property (cache_tracker_merge_valid_d |->
      (((state_q[cache_tracker_merge_entry_d] == ENTRY_SEARCH)
      || (state_q[cache_tracker_merge_entry_d] == ENTRY_RELEASE))
      && !tracker_cache_entry_drained[cache_tracker_merge_entry_d]))
  else $error("%m: merge into a free or drained entry");

  tracker_answer_for_searching_entry :
  assert property (search_tracker_resp_valid |->
      (state_q[search_tracker_resp_entry] == ENTRY_SEARCH))
  else $error("%m: search answer for an entry that is not searching");

  tracker_fill_from_filling_entry :
  assert property (tracker_cache_fill_valid |-> (state_q[tracker_cache_fill_entry] == ENTRY_FILL))
  else $error("%m: fill offered for an entry not in its fill state");

  tracker_free_after_fill :
  assert property (cache_tracker_free_valid |-> (state_q[cache_tracker_free_entry] == ENTRY_DONE))
  else $error("%m: entry freed before its fill was taken");

  tracker_release_ordered :
  assert property (release_fire |-> (ordered_q[release_entry]
      && (state_q[release_entry] == ENTRY_RELEASE) && (chain_count_q[release_entry] != '0)))
  else $error("%m: release from an entry that may not release");

  tracker_offer_is_free :
  assert property (tracker_cache_entry_avail |-> (state_q[tracker_cache_free_entry] == ENTRY_FREE))
  else $error("%m: offered entry %0d is in use", tracker_cache_free_entry);

  tracker_offer_follows_free :
  assert property (((free_count != 0) && !tracker_cache_entry_avail) |=> tracker_cache_entry_avail)
  else $error("%m: a free entry was not offered");

  tracker_empty_exact :
  assert property (tracker_empty == ((free_count == MISS_ENTRIES) && (out_count == '0)))
  else $error("%m: empty flag differs from the entries and the release FIFO");

  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_entry
    tracker_searching_entry_has_chain :
    assert property ((state_q[entry] == ENTRY_SEARCH) |-> (chain_count_q[entry] != '0))
    else $error("%m: entry %0d searching with an empty chain", entry);

    tracker_drained_chain_empty :
    assert property (tracker_cache_entry_drained[entry] |-> !(chain_count_q[entry] != '0))
    else $error("%m: entry %0d drained with packets in its chain", entry);

    tracker_free_chain_empty :
    assert property ((state_q[entry] == ENTRY_FREE) |-> !(chain_count_q[entry] != '0))
    else $error("%m: free entry %0d holds a chain", entry);

    tracker_drained_stays_until_free :
    assert property (tracker_cache_entry_drained[entry] |=>
        (tracker_cache_entry_drained[entry] || (state_q[entry] == ENTRY_FREE)))
    else $error("%m: entry %0d left the drained states without being freed", entry);
  end

  int unsigned free_count;

  always_comb begin
    free_count = 0;
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      free_count += int'(state_q[entry] == ENTRY_FREE);
    end
  end

  // CHAIN WALK
  // Every chain is followed from head to tail. A slot reached twice is in two chains or in a
  // loop, and the slots reached must be exactly the used ones.
  logic        [   POOL_SLOTS-1:0] reached;
  logic                            walk_ok;
  logic                            walk_count_ok;
  int unsigned                     walk_length;
  int unsigned                     used_count;

  logic        [POOL_ID_WIDTH-1:0] walk_slot;
  logic                            walk_at_tail;

  always_comb begin
    walk_slot     = '0;
    walk_at_tail  = 1'b0;
    used_count    = $countones(pool_used);
    reached       = '0;
    walk_ok       = 1'b1;
    walk_count_ok = 1'b1;
    walk_length   = 0;
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      if ((chain_count_q[entry] != '0)) begin
        walk_slot    = head_q[entry];
        walk_at_tail = 1'b0;
        walk_length  = 0;
        for (int unsigned step = 0; step < POOL_SLOTS; step++) begin
          if (!walk_at_tail) begin
            if (reached[walk_slot] || !pool_used[walk_slot]) begin
              walk_ok = 1'b0;
            end
            reached[walk_slot] = 1'b1;
            walk_length++;
            if (walk_slot == tail_q[entry]) begin
              walk_at_tail = 1'b1;
            end else begin
              walk_slot = pool_slot[walk_slot].link;
            end
          end
        end
        if (!walk_at_tail) begin
          walk_ok = 1'b0;
        end
        if (walk_length != 32'(chain_count_q[entry])) begin
          walk_count_ok = 1'b0;
        end
      end
    end
  end

  tracker_chains_disjoint :
  assert property (walk_ok)
  else $error("%m: a slot is in two chains, in a loop, or not in use");

  tracker_chain_count :
  assert property (walk_count_ok)
  else $error("%m: a chain count differs from the length of its chain");

  tracker_no_lost_slot :
  assert property (reached == pool_used)
  else $error("%m: a used slot is on no chain");

  // A released slot is counted free one cycle after it leaves the used set.
  tracker_pool_count :
  assert property (32'(pool_free_count) + used_count + 32'(pool_release_q) == POOL_SLOTS)
  else $error("%m: free slot count differs from the used slots");

  tracker_free_slot_unused :
  assert property ((pool_free_count != '0) |-> (pool_offer_valid && !pool_used[pool_free_slot]))
  else $error("%m: slot count nonzero without a free offered slot");

  tracker_append_has_slot :
  assert property (append_valid |-> (pool_free_count != '0))
  else $error("%m: append with no free slot");

  // CHAIN ORDER AND HANDLES
  // The checker keeps the append stamp and entry of every slot and the handles held in the pool.
  // A release must take the oldest slot of its entry, and every handle leaves once.
  logic [             31:0] append_stamp_q;
  logic [             31:0] slot_stamp_q        [     POOL_SLOTS];
  logic [MISS_ID_WIDTH-1:0] slot_entry_q        [     POOL_SLOTS];
  logic                     handle_held_q       [1<<HANDLE_WIDTH];
  logic                     release_oldest;
  logic                     release_handle_held;
  logic                     append_handle_new;

  always_comb begin
    release_oldest = slot_entry_q[release_slot] == release_entry;
    for (int unsigned slot = 0; slot < POOL_SLOTS; slot++) begin
      if (pool_used[slot] && (slot_entry_q[slot] == release_entry)
          && (slot_stamp_q[slot] < slot_stamp_q[release_slot])) begin
        release_oldest = 1'b0;
      end
    end
    release_handle_held = handle_held_q[release_handle];
    append_handle_new   = !handle_held_q[cache_tracker_handle_d];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_stamp_q <= '0;
      for (int unsigned handle = 0; handle < (1 << HANDLE_WIDTH); handle++) begin
        handle_held_q[handle] <= 1'b0;
      end
    end else begin
      if (release_fire) begin
        handle_held_q[release_handle] <= 1'b0;
      end
      if (append_valid) begin
        append_stamp_q                        <= append_stamp_q + 1;
        slot_stamp_q[pool_free_slot]          <= append_stamp_q;
        slot_entry_q[pool_free_slot]          <= append_entry;
        handle_held_q[cache_tracker_handle_d] <= 1'b1;
      end
    end
  end

  tracker_chain_order :
  assert property (release_fire |-> release_oldest)
  else
    $error("%m: entry %0d released slot %0d ahead of an older packet", release_entry, release_slot);

  tracker_release_once :
  assert property (release_fire |-> release_handle_held)
  else $error("%m: handle %0d released without being held", release_handle);

  tracker_handle_unique :
  assert property (append_valid |-> append_handle_new)
  else $error("%m: handle %0d appended while already waiting", cache_tracker_handle_d);

  // DEFAULT ACTION AT RELEASE
  // The checker keeps its own copy of each entry's no-match flag and of the release FIFO. A
  // no-match result must carry the register value of the cycle before its release, so a header
  // accepted after a write can never leave with the old value.
  logic [MISS_ENTRIES-1:0] no_match_q;
  logic [ACTION_WIDTH-1:0] default_previous_q;
  logic [RELEASE_FIFO_DEPTH-1:0] shadow_check_q;
  logic [RELEASE_FIFO_DEPTH-1:0][ACTION_WIDTH-1:0] shadow_action_q;
  logic [RELEASE_COUNT_WIDTH-1:0] shadow_count_q;
  logic shadow_pop;
  logic shadow_write;

  assign shadow_pop = tracker_arb_valid && arb_tracker_ready;
  assign shadow_write = 1'(shadow_count_q - RELEASE_COUNT_WIDTH'(shadow_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_match_q         <= '0;
      default_previous_q <= '0;
      shadow_check_q     <= '0;
      shadow_action_q    <= '0;
      shadow_count_q     <= '0;
    end else begin
      default_previous_q <= cfg_default_action;
      if (search_tracker_resp_valid) begin
        no_match_q[search_tracker_resp_entry] <= search_tracker_resp_result.no_match;
      end
      if (shadow_pop) begin
        shadow_check_q[0]  <= shadow_check_q[1];
        shadow_action_q[0] <= shadow_action_q[1];
      end
      if (release_fire) begin
        shadow_check_q[shadow_write]  <= no_match_q[release_entry];
        shadow_action_q[shadow_write] <= default_previous_q;
      end
      shadow_count_q <= shadow_count_q + RELEASE_COUNT_WIDTH'(release_fire)
          - RELEASE_COUNT_WIDTH'(shadow_pop);
    end
  end

  tracker_no_match_takes_register :
  assert property ((shadow_pop && shadow_check_q[0]) |->
      (tracker_arb_result.action == shadow_action_q[0]))
  else $error("%m: no-match result of handle %0d carries action %h, register held %h",
              tracker_arb_result.handle, tracker_arb_result.action, shadow_action_q[0]);

  tracker_shadow_count :
  assert property (shadow_count_q == out_count)
  else $error("%m: release FIFO count %0d, checker count %0d", out_count, shadow_count_q);

  // FAIRNESS
  // With round-robin selection a waiting entry is passed over at most once by each other entry.
  logic [MISS_ENTRIES-1:0][5:0] passed_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
        if (!releasable[entry] || (release_fire && (release_entry == MISS_ID_WIDTH'(entry)))) begin
          passed_over_q[entry] <= '0;
        end else if (release_fire) begin
          passed_over_q[entry] <= passed_over_q[entry] + 1'b1;
        end
      end
    end
  end

  for (genvar entry = 0; entry < MISS_ENTRIES; entry++) begin : g_fair
    tracker_release_fair :
    assert property (passed_over_q[entry] <= 6'(MISS_ENTRIES))
    else $error("%m: entry %0d passed over by %0d releases", entry, passed_over_q[entry]);
  end

endmodule

bind cal_miss_tracker cal_miss_tracker_sva u_cal_miss_tracker_sva (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .state_q                    (state_q),
    .chain_count_q              (chain_count_q),
    .head_q                     (head_q),
    .tail_q                     (tail_q),
    .ordered_q                  (ordered_q),
    .releasable                 (releasable),
    .pool_used                  (u_pool.used_q),
    .pool_slot                  (u_pool.slot_q),
    .pool_free_count            (tracker_cache_pool_free),
    .pool_free_slot             (pool_free_slot),
    .pool_offer_valid           (u_pool.offer_valid_q),
    .pool_release_q             (u_pool.release_q),
    .out_count                  (out_count_q),
    .release_fire               (release_fire),
    .release_entry              (release_entry_q),
    .release_slot               (release_slot),
    .release_handle             (release_handle),
    .append_valid               (append_valid),
    .append_entry               (append_entry),
    .cache_tracker_alloc_valid_d(cache_tracker_alloc_valid_d),
    .cache_tracker_alloc_entry_d(cache_tracker_alloc_entry_d),
    .cache_tracker_merge_valid_d(cache_tracker_merge_valid_d),
    .cache_tracker_merge_entry_d(cache_tracker_merge_entry_d),
    .cache_tracker_handle_d     (cache_tracker_handle_d),
    .tracker_cache_entry_avail  (tracker_cache_entry_avail),
    .tracker_cache_free_entry   (tracker_cache_free_entry),
    .tracker_cache_entry_drained(tracker_cache_entry_drained),
    .tracker_cache_fill_valid   (tracker_cache_fill_valid),
    .tracker_cache_fill_entry   (tracker_cache_fill_entry),
    .tracker_cache_fill_set     (tracker_cache_fill_set),
    .tracker_cache_fill_way     (tracker_cache_fill_way),
    .tracker_cache_fill_result  (tracker_cache_fill_result),
    .cache_tracker_fill_ready   (cache_tracker_fill_ready),
    .cache_tracker_free_valid   (cache_tracker_free_valid),
    .cache_tracker_free_entry   (cache_tracker_free_entry),
    .search_tracker_resp_valid  (search_tracker_resp_valid),
    .search_tracker_resp_entry  (search_tracker_resp_entry),
    .search_tracker_resp_result (search_tracker_resp_result),
    .cfg_default_action         (cfg.default_action),
    .tracker_arb_valid          (tracker_arb_valid),
    .tracker_arb_result         (tracker_arb_result),
    .arb_tracker_ready          (arb_tracker_ready),
    .tracker_empty              (tracker_empty)
);
