// Bound checks of the fragment table RAM ports, write-back queue and entry invariants.
module cal_frag_table_sva
  import cal_pkg::*;
  import cal_frag_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_hold,
    input logic [FRAG_WB_COUNT_WIDTH-1:0] wb_count,
    input logic wb_check,
    input logic wb_checked,
    input logic wb_write,
    input logic wb_read,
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
    input logic wb_gen_match,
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
    input logic view_lookup_read,
    input logic sweep_read,
    input logic decide_alloc_d,
    input logic decide_state_write_d,
    input logic state_fresh,
    input logic state_forward,
    input logic head_load,
    input logic head_valid,
    input logic [FRAG_ENTRIES-1:0] valid_q,
    input logic [FRAG_ENTRIES-1:0] known_q,
    input logic [FRAG_SET_WIDTH-1:0] decide_set_d,
    input logic [FRAG_WAYS-1:0] head_set_valid_q,
    input logic [FRAG_WAYS-1:0] head_set_known_q,
    input logic [FRAG_TICK_WIDTH-1:0] tick,
    input cal_frag_ticks_t head_created,
    input cal_frag_ticks_t head_age
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // KEY AND STATE RAMS
  frag_sweep_not_lookup :
  assert property (!(sweep_read && view_lookup_read))
  else $error("%m: sweep read and lookup read in one cycle");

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
  logic [FRAG_WAYS-1:0] head_age_right;

  always_comb begin
    for (int unsigned way = 0; way < FRAG_WAYS; way++) begin
      head_set_valid[way] = valid_q[{decide_set_d, FRAG_WAY_WIDTH'(way)}];
      head_set_known[way] = known_q[{decide_set_d, FRAG_WAY_WIDTH'(way)}];
      head_age_right[way] = head_age[way] == FRAG_TICK_WIDTH'(tick - head_created[way]);
    end
  end

  frag_head_valid_flops :
  assert property ((head_set_valid_q == head_set_valid) && (head_set_known_q == head_set_known))
  else $error("%m: head set flops differ from the entry flops of the head set");

  frag_head_age :
  assert property (head_valid |-> (head_age_right == '1))
  else $error("%m: registered way age differs from the tick and the creation time");

  // WRITE-BACKS
  frag_wb_bound :
  assert property (wb_count <= FRAG_WB_COUNT_WIDTH'(FRAG_WB_DEPTH))
  else $error("%m: write-back queue overflow");

  frag_wb_only_when_ready :
  assert property (arb_frag_wb_valid |-> frag_arb_wb_ready)
  else $error("%m: write-back sent while not ready");

  frag_wb_write_checked :
  assert property (wb_write |-> wb_checked)
  else $error("%m: write-back written before its generation check");

  frag_wb_check_follows_read :
  assert property (wb_check |-> $past(wb_grant && !wb_checked))
  else $error("%m: write-back check without its read");

  frag_wb_forced_cover :
  cover property (wb_wait >= FRAG_AGE_WIDTH'(FRAG_FORCE_AGE) ##[1:8] wb_grant);

  frag_wb_drop_cover :
  cover property (wb_check && !wb_checked ##1 !wb_checked && (wb_count == '0));

  // WRITE-BACK OWNER
  // The checker counts every allocation of an entry at full width and keeps, for every tag, the
  // count of the allocation that issued it. A write-back may write only into that allocation,
  // and one that is still current may be dropped only when its entry was freed or is taken in
  // the check cycle. Each fault is flagged at the edge and asserted one cycle later, so the
  // queue mirror is never read while it is being updated.
  localparam longint unsigned NoOwner = '1;

  longint unsigned alloc_count     [FRAG_ENTRIES];
  longint unsigned issued          [int]          [$];
  longint unsigned queued_owner    [           $];
  logic            owner_stale_q;
  logic            owner_drop_q;
  logic            owner_alias_q;
  logic            owner_missing_q;
  logic            known_write_q;

  function automatic int tag_key(cal_frag_tag_t tag);
    return int'({tag.index, tag.gen});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < FRAG_ENTRIES; entry++) alloc_count[entry] = 0;
      issued.delete();
      queued_owner.delete();
      owner_stale_q   <= 1'b0;
      owner_drop_q    <= 1'b0;
      owner_alias_q   <= 1'b0;
      owner_missing_q <= 1'b0;
      known_write_q   <= 1'b0;
    end else begin
      longint unsigned head_owner;
      longint unsigned current;
      longint unsigned arriving;
      int              key;
      head_owner = (queued_owner.size() > 0) ? queued_owner[0] : NoOwner;
      current = alloc_count[wb_index];

      // Checks of the queue head
      owner_stale_q <= wb_write && (head_owner != current);
      owner_drop_q <= wb_check && !wb_gen_match && valid_q[wb_index] && (head_owner == current)
          && !(decide_alloc_d && (decide_entry_d == wb_index));
      known_write_q <= wb_write && known_q[wb_index];

      // Tags issued at D, before the arrivals, because the unit testbench may present a
      // write-back in the cycle of its tag
      owner_alias_q <= 1'b0;
      if (tag_issue) begin
        key = tag_key(frag_cache_tag_d);
        current = alloc_count[decide_entry_d] + (decide_alloc_d ? 1 : 0);
        if (issued.exists(key)) begin
          foreach (issued[key][position]) begin
            if (issued[key][position] != current) owner_alias_q <= 1'b1;
          end
        end
        issued[key].push_back(current);
      end

      // Queue mirror
      if (wb_pop && (queued_owner.size() > 0)) void'(queued_owner.pop_front());
      owner_missing_q <= 1'b0;
      if (arb_frag_wb_valid) begin
        key = tag_key(arb_frag_wb_tag);
        arriving = NoOwner;
        if (issued.exists(key) && (issued[key].size() > 0)) begin
          arriving = issued[key].pop_front();
        end else begin
          owner_missing_q <= 1'b1;
        end
        queued_owner.push_back(arriving);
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

  frag_wb_generation_unique :
  assert property (!owner_alias_q)
  else $error("%m: tag issued with the generation of an earlier allocation still in flight");

  frag_wb_issued :
  assert property (!owner_missing_q)
  else $error("%m: write-back without an issued tag");

  frag_wb_known_cover :
  cover property (known_write_q);

  // RESULT RAM PORT
  frag_result_ram_one_reader :
  assert property ($onehot0({decide_read_d, wb_read, park_result_read}))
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
    .wb_check               (wb_check_q),
    .wb_checked             (wb_checked_q),
    .wb_write               (wb_write),
    .wb_read                (wb_read),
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
    .wb_gen_match           (wb_gen_match),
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
    .view_lookup_read       (view_lookup_read),
    .sweep_read             (sweep_read),
    .decide_alloc_d         (decide_update_d.valid),
    .decide_state_write_d   (decide_state_write_d),
    .state_fresh            (u_decide.state_fresh_q),
    .state_forward          (u_decide.state_forward),
    .head_load              (u_decide.head_load),
    .head_valid             (u_decide.head_valid_q),
    .valid_q                (valid_q),
    .known_q                (known_q),
    .decide_set_d           (decide_set_d),
    .head_set_valid_q       (head_set_valid_q),
    .head_set_known_q       (head_set_known_q),
    .tick                   (tick_q),
    .head_created           (u_decide.head_view_q.created),
    .head_age               (u_decide.head_age_q)
);
