// Bound checks of the fragment table RAM ports, write-back queue and entry invariants.
module cal_frag_table_sva
  import cal_pkg::*;
  import cal_frag_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_hold,
    input logic [FRAG_WB_COUNT_WIDTH-1:0] wb_count,
    input logic wb_write,
    input logic wb_grant,
    input logic [FRAG_INDEX_WIDTH-1:0] wb_index,
    input logic [FRAG_INDEX_WIDTH-1:0] park_result_index,
    input logic decide_reads_wb_entry,
    input logic [FRAG_AGE_WIDTH-1:0] wb_wait,
    input logic arb_frag_wb_valid,
    input cal_frag_tag_t arb_frag_wb_tag,
    input logic tag_issue,
    input cal_frag_tag_t frag_cache_tag_d,
    input logic [FRAG_INDEX_WIDTH-1:0] decide_entry_d,
    input logic wb_pop,
    input logic frag_arb_wb_ready,
    input logic frag_arb_release_valid,
    input cal_result_t frag_arb_release_result,
    input logic arb_frag_release_ready,
    input logic frag_cache_hold_req,
    input logic frag_cache_bypass_d,
    input logic frag_cache_tag_valid_d,
    input logic decide_read_d,
    input logic decide_result_write_d,
    input logic park_result_read,
    input logic decide_park_d,
    input logic park_full,
    input logic [FRAG_SLOT_COUNT_WIDTH-1:0] park_used,
    input cal_frag_slot_t [FRAG_PARK_SLOTS-1:0] park_slot,
    input logic [FRAG_PARK_SLOTS-1:0][FRAG_INDEX_WIDTH-1:0] park_entry,
    input logic [FRAG_PARK_SLOTS-1:0] park_candidate,
    input logic view_lookup_read,
    input logic sweep_read,
    input logic decide_alloc_d,
    input logic decide_commit,
    input logic decide_hit,
    input logic decide_state_write_d,
    input logic state_fresh,
    input logic state_forward,
    input logic head_load,
    input logic head_valid,
    input logic [FRAG_ENTRIES-1:0] valid_q,
    input logic [FRAG_ENTRIES-1:0] known_q,
    input logic [FRAG_ENTRIES-1:0] reserved_q,
    input logic [FRAG_SET_WIDTH-1:0] decide_set_d,
    input logic [FRAG_WAYS-1:0] head_set_valid_q,
    input logic [FRAG_WAYS-1:0] head_set_known_q,
    input logic [FRAG_WAYS-1:0] head_set_reserved_q,
    input logic [FRAG_TICK_WIDTH-1:0] tick,
    input cal_frag_ticks_t head_created,
    input logic [FRAG_WAYS-1:0] head_expired,
    input logic [15:0] table_frag_timeout,  // registered copy used by the table
    input logic [15:0] cfg_frag_timeout,
    input logic [FRAG_TICK_WIDTH-1:0] decide_created
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // KEY AND STATE RAMS
  frag_sweep_not_lookup :
  assert property (!(sweep_read && view_lookup_read))
  else $error("%m: sweep read and lookup read in one cycle");

  frag_alloc_is_commit :
  assert property (decide_alloc_d == (decide_commit && !decide_hit))
  else $error("%m: allocation differs from a commit without a series hit");

  frag_alloc_writes_state :
  assert property (decide_alloc_d |-> decide_state_write_d)
  else $error("%m: allocation without its state write");

  frag_forward_only_on_load :
  assert property (state_forward && head_load |=> !state_fresh)
  else $error("%m: forwarded state overwritten by the RAM read");

  frag_state_forward_cover :
  cover property (state_forward && head_load);

  // HEAD SET FLOPS
  logic [FRAG_WAYS-1:0] head_set_valid;
  logic [FRAG_WAYS-1:0] head_set_known;
  logic [FRAG_WAYS-1:0] head_set_reserved;
  logic [FRAG_WAYS-1:0] head_expired_right;
  logic [15:0] table_frag_timeout_q;

  // The expiry of a head way is compared one cycle before it is used
  always_ff @(posedge clk) begin
    table_frag_timeout_q <= table_frag_timeout;
  end

  always_comb begin
    for (int unsigned way = 0; way < FRAG_WAYS; way++) begin
      head_set_valid[way] = valid_q[{decide_set_d, FRAG_WAY_WIDTH'(way)}];
      head_set_known[way] = known_q[{decide_set_d, FRAG_WAY_WIDTH'(way)}];
      head_set_reserved[way] = reserved_q[{decide_set_d, FRAG_WAY_WIDTH'(way)}];
      head_expired_right[way] = head_expired[way]
          == frag_expired(tick, head_created[way], table_frag_timeout_q);
    end
  end

  frag_head_valid_flops :
  assert property ((head_set_valid_q == head_set_valid) && (head_set_known_q == head_set_known)
      && (head_set_reserved_q == head_set_reserved))
  else $error("%m: head set flops differ from the entry flops of the head set");

  // PARK KNOWN BITS
  // A live slot holds the known bit of its entry, and the release candidates are the heads
  // whose series result is known or whose series timed out.
  logic [FRAG_PARK_SLOTS-1:0] park_known_right;
  logic [FRAG_PARK_SLOTS-1:0] park_candidate_right;

  always_comb begin
    for (int unsigned slot = 0; slot < FRAG_PARK_SLOTS; slot++) begin
      park_known_right[slot] = !park_slot[slot].valid || park_slot[slot].dead
          || (park_slot[slot].known == known_q[park_entry[slot]]);
      park_candidate_right[slot] = park_candidate[slot] == (park_slot[slot].valid
          && park_slot[slot].head && !park_slot[slot].picked
          && (park_slot[slot].dead || known_q[park_entry[slot]]));
    end
  end

  frag_park_known :
  assert property (park_known_right == '1)
  else $error("%m: known bit of a live park slot differs from the known bit of its entry");

  frag_park_candidates :
  assert property (park_candidate_right == '1)
  else $error("%m: park release candidates differ from the known heads and timed-out heads");

  frag_park_known_cover :
  cover property (decide_park_d && known_q[decide_entry_d]);

  frag_head_expired :
  assert property (head_valid |-> (head_expired_right == '1))
  else $error("%m: registered way expiry differs from the tick and the creation time");

  // WRITE-BACKS
  frag_wb_bound :
  assert property (wb_count <= FRAG_WB_COUNT_WIDTH'(FRAG_WB_DEPTH))
  else $error("%m: write-back queue overflow");

  frag_wb_only_when_ready :
  assert property (arb_frag_wb_valid |-> frag_arb_wb_ready)
  else $error("%m: write-back sent while not ready");

  frag_wb_forced_cover :
  cover property (wb_wait >= FRAG_AGE_WIDTH'(FRAG_FORCE_AGE) ##[1:8] wb_grant);

  frag_wb_drop_cover :
  cover property (wb_pop && !wb_write);

  // WRITE-BACK OWNER
  // The checker counts every allocation of an entry at full width and keeps, for every tag, the
  // count of the allocation that issued it. A write-back may write only into that allocation,
  // and one whose allocation is still current and live must not be dropped. An entry owes at
  // most one write-back, its reserved bit is set exactly while it owes one, and no series is
  // allocated in it meanwhile. Each fault is flagged at the edge and asserted one cycle later,
  // so the queue mirror is never read while it is being updated.
  localparam longint unsigned NoOwner = '1;
  // Cycles from the arrival of a write-back to its removal from the queue, two below the
  // specification's 64 cycles from the first cycle of res_valid
  localparam longint unsigned WritebackWaitMax = 62;

  longint unsigned alloc_count     [FRAG_ENTRIES];
  int unsigned     owed            [FRAG_ENTRIES];
  longint unsigned issued          [FRAG_ENTRIES] [$];
  longint unsigned queued_owner    [           $];
  longint unsigned queued_arrival  [           $];
  longint unsigned now;
  logic            owner_stale_q;
  logic            owner_drop_q;
  logic            owner_twice_q;
  logic            owner_missing_q;
  logic            reserved_wrong_q;
  logic            wait_long_q;
  logic            known_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < FRAG_ENTRIES; entry++) begin
        alloc_count[entry] = 0;
        owed[entry] = 0;
        issued[entry].delete();
      end
      queued_owner.delete();
      queued_arrival.delete();
      now = 0;
      owner_stale_q    <= 1'b0;
      owner_drop_q     <= 1'b0;
      owner_twice_q    <= 1'b0;
      owner_missing_q  <= 1'b0;
      reserved_wrong_q <= 1'b0;
      wait_long_q      <= 1'b0;
      known_write_q    <= 1'b0;
    end else begin
      longint unsigned head_owner;
      longint unsigned current;
      longint unsigned arriving;
      int              entry;
      now++;
      head_owner = (queued_owner.size() > 0) ? queued_owner[0] : NoOwner;
      current = alloc_count[wb_index];

      // Checks of the queue head
      owner_stale_q <= wb_write && (head_owner != current);
      owner_drop_q <= wb_pop && !wb_write && valid_q[wb_index] && (head_owner == current);
      known_write_q <= wb_write && known_q[wb_index];
      wait_long_q <= wb_pop && (queued_arrival.size() > 0)
          && (now - queued_arrival[0] > WritebackWaitMax);

      // The reserved bits as they were before this edge
      reserved_wrong_q <= 1'b0;
      for (int index = 0; index < FRAG_ENTRIES; index++) begin
        if (reserved_q[index] != (owed[index] != 0)) reserved_wrong_q <= 1'b1;
      end

      // Tags issued at D, before the arrivals, because the unit testbench may present a
      // write-back in the cycle of its tag
      owner_twice_q <= 1'b0;
      if (tag_issue) begin
        entry = int'(frag_cache_tag_d.index);
        current = alloc_count[decide_entry_d] + (decide_alloc_d ? 1 : 0);
        if (owed[entry] != 0) owner_twice_q <= 1'b1;
        owed[entry]++;
        issued[entry].push_back(current);
      end

      // Queue mirror
      if (wb_pop && (queued_owner.size() > 0)) begin
        void'(queued_owner.pop_front());
        void'(queued_arrival.pop_front());
        if (owed[wb_index] != 0) owed[wb_index]--;
      end
      owner_missing_q <= 1'b0;
      if (arb_frag_wb_valid) begin
        entry = int'(arb_frag_wb_tag.index);
        arriving = NoOwner;
        if (issued[entry].size() > 0) begin
          arriving = issued[entry].pop_front();
        end else begin
          owner_missing_q <= 1'b1;
        end
        queued_owner.push_back(arriving);
        queued_arrival.push_back(now);
      end
      if (decide_alloc_d) alloc_count[decide_entry_d] = alloc_count[decide_entry_d] + 1;
    end
  end

  frag_wb_owner_current :
  assert property (!owner_stale_q)
  else $error("%m: write-back of an earlier allocation of its entry was written");

  frag_wb_owner_kept :
  assert property (!owner_drop_q)
  else $error("%m: write-back of the current allocation of a live entry was dropped");

  frag_wb_tag_unique :
  assert property (!owner_twice_q)
  else $error("%m: tag issued for an entry that still owes a write-back");

  frag_wb_issued :
  assert property (!owner_missing_q)
  else $error("%m: write-back without an issued tag");

  frag_reserved_while_owed :
  assert property (!reserved_wrong_q)
  else $error("%m: reserved bit differs from the write-backs owed to the entry");

  frag_no_alloc_reserved :
  assert property (decide_alloc_d |-> !reserved_q[decide_entry_d])
  else $error("%m: series allocated in a reserved entry");

  frag_wb_wait_bound :
  assert property (!wait_long_q)
  else $error("%m: write-back left the queue more than %0d cycles after it came", WritebackWaitMax);

  // SWEEP BOUND
  // An expired series must be freed within the specification's 1,538 cycles of the cycle in
  // which it expired. The checker keeps the creation tick of every allocation.
  localparam longint unsigned SweepFreeMax = 1538;

  logic    [FRAG_TICK_WIDTH-1:0] created_tick   [FRAG_ENTRIES];
  longint unsigned               expired_cycles [FRAG_ENTRIES];
  logic                          sweep_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < FRAG_ENTRIES; entry++) expired_cycles[entry] = 0;
      sweep_late_q <= 1'b0;
    end else begin
      logic late;
      late = 1'b0;
      for (int entry = 0; entry < FRAG_ENTRIES; entry++) begin
        if (valid_q[entry] && (FRAG_TICK_WIDTH'(tick - created_tick[entry])
                               > FRAG_TICK_WIDTH'(cfg_frag_timeout))) begin
          expired_cycles[entry]++;
          if (expired_cycles[entry] > SweepFreeMax) late = 1'b1;
        end else begin
          expired_cycles[entry] = 0;
        end
      end
      sweep_late_q <= late;
      if (decide_alloc_d) begin
        created_tick[decide_entry_d] = decide_created;
        expired_cycles[decide_entry_d] = 0;
      end
    end
  end

  frag_sweep_bound :
  assert property (!sweep_late_q)
  else $error("%m: expired series still valid %0d cycles after it expired", SweepFreeMax);

  frag_wb_known_cover :
  cover property (known_write_q);

  // Counted for the top-level tests, which read no coverage data
  always @(posedge clk) begin
    if (rst_n && known_write_q) cal_cover_count_pkg::frag_wb_known_cycles++;
  end

  frag_reserved_dead_cover :
  cover property (wb_pop && !wb_write);

  // RESULT RAM PORT
  frag_result_ram_one_reader :
  assert property ($onehot0({decide_read_d, park_result_read}))
  else $error("%m: two reads of the result RAM in one cycle");

  frag_result_ram_one_writer :
  assert property (!(decide_result_write_d && wb_write))
  else $error("%m: two writes of the result RAM in one cycle");

  frag_wb_write_not_read :
  assert property (wb_write |->
      !((park_result_read && (park_result_index == wb_index)) || decide_reads_wb_entry))
  else $error("%m: result RAM read of the entry that a write-back writes");

  frag_decide_one_port_use :
  assert property (!(decide_read_d && decide_result_write_d))
  else $error("%m: direct read and result write at D in one cycle");

  // PARK POOL
  frag_park_bound :
  assert property (park_used <= FRAG_SLOT_COUNT_WIDTH'(FRAG_PARK_SLOTS))
  else $error("%m: park pool overflow");

  frag_no_park_when_full :
  assert property (park_full |-> !decide_park_d)
  else $error("%m: fragment parked in a full pool");

  // RELEASE PORT
  frag_release_held :
  assert property ((frag_arb_release_valid && !arb_frag_release_ready) |=>
      (frag_arb_release_valid && $stable(
      frag_arb_release_result
  )))
  else $error("%m: release dropped or changed before it was taken");

  // D OUTPUTS
  frag_tag_not_bypassed :
  assert property (!(frag_cache_tag_valid_d && frag_cache_bypass_d))
  else $error("%m: a bypassed header carries a write-back tag");

  frag_hold_known :
  assert property (!$isunknown({frag_cache_hold_req, frag_arb_release_valid, frag_arb_wb_ready}))
  else $error("%m: control output unknown");

  frag_hold_follows_pipe :
  cover property (frag_cache_hold_req ##2 pipe_hold);

endmodule

bind cal_frag_table cal_frag_table_sva u_cal_frag_table_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .pipe_hold              (pipe_hold),
    .wb_count               (wb_count_q),
    .wb_write               (wb_write),
    .wb_grant               (wb_grant),
    .wb_index               (wb_index),
    .park_result_index      (park_result_index),
    .decide_reads_wb_entry  (decide_read_d && (decide_entry_d == wb_index)),
    .wb_wait                (wb_wait_q),
    .arb_frag_wb_valid      (arb_frag_wb_valid),
    .arb_frag_wb_tag        (arb_frag_wb_tag),
    .tag_issue              (u_decide.pop && frag_cache_tag_valid_d),
    .frag_cache_tag_d       (frag_cache_tag_d),
    .decide_entry_d         (decide_entry_d),
    .wb_pop                 (wb_pop),
    .frag_arb_wb_ready      (frag_arb_wb_ready),
    .frag_arb_release_valid (frag_arb_release_valid),
    .frag_arb_release_result(frag_arb_release_result),
    .arb_frag_release_ready (arb_frag_release_ready),
    .frag_cache_hold_req    (frag_cache_hold_req),
    .frag_cache_bypass_d    (frag_cache_bypass_d),
    .frag_cache_tag_valid_d (frag_cache_tag_valid_d),
    .decide_read_d          (decide_read_d),
    .decide_result_write_d  (decide_result_write_d),
    .park_result_read       (park_result_read),
    .decide_park_d          (decide_park_d),
    .park_full              (park_full),
    .park_used              (u_park.used_q),
    .park_slot              ({u_park.g_bank[1].u_bank.slot_q, u_park.g_bank[0].u_bank.slot_q}),
    .park_entry             ({u_park.g_bank[1].u_bank.entry_q, u_park.g_bank[0].u_bank.entry_q}),
    .park_candidate         ({u_park.g_bank[1].u_bank.candidate, u_park.g_bank[0].u_bank.candidate}),
    .view_lookup_read       (view_lookup_read),
    .sweep_read             (sweep_read),
    .decide_alloc_d         (decide_update_d.valid),
    .decide_commit          (u_decide.decide_commit_d),
    .decide_hit             (u_decide.hit),
    .decide_state_write_d   (decide_state_write_d),
    .state_fresh            (u_decide.state_fresh_q),
    .state_forward          (u_decide.state_forward),
    .head_load              (u_decide.head_load),
    .head_valid             (u_decide.head_valid_q),
    .valid_q                (valid_q),
    .known_q                (known_q),
    .reserved_q             (reserved_q),
    .decide_set_d           (decide_set_d),
    .head_set_valid_q       (head_set_valid_q),
    .head_set_known_q       (head_set_known_q),
    .head_set_reserved_q    (head_set_reserved_q),
    .tick                   (tick_q),
    .head_created           (u_decide.head_view_q.created),
    .head_expired           (u_decide.head_expired_q),
    .table_frag_timeout     (cfg_frag_timeout_q),
    .cfg_frag_timeout       (cfg.frag_timeout),
    .decide_created         (decide_update_d.created)
);
