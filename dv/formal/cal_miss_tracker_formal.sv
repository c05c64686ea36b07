// Formal harness of the miss tracker chains and release FIFO, bound into cal_miss_tracker.
module cal_miss_tracker_formal
  import cal_pkg::*;
  import cal_tracker_pkg::*;
#(
    parameter int unsigned ENTRIES_USED = 4,
    parameter int unsigned SLOTS_USED   = 8
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         alloc_valid,
    input logic          [       MISS_ID_WIDTH-1:0]     alloc_entry,
    input logic                                         alloc_pred_valid,
    input logic          [       MISS_ID_WIDTH-1:0]     alloc_pred,
    input logic                                         merge_valid,
    input logic          [       MISS_ID_WIDTH-1:0]     merge_entry,
    input logic          [        HANDLE_WIDTH-1:0]     append_handle,
    input logic                                         entry_avail,
    input logic          [       MISS_ID_WIDTH-1:0]     free_entry,
    input logic          [         POOL_ID_WIDTH:0]     pool_free,
    input logic          [        MISS_ENTRIES-1:0]     entry_drained,
    input logic                                         fill_valid,
    input logic          [       MISS_ID_WIDTH-1:0]     fill_entry,
    input logic                                         fill_ready,
    input logic                                         free_valid,
    input logic          [       MISS_ID_WIDTH-1:0]     freed_entry,
    input logic                                         resp_valid,
    input logic          [       MISS_ID_WIDTH-1:0]     resp_entry,
    input logic                                         arb_valid,
    input cal_result_t                                  arb_result,
    input logic                                         arb_ready,
    // internal state
    input logic          [        MISS_ENTRIES-1:0][POOL_ID_WIDTH:0] chain_count,
    input logic          [        MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] head,
    input logic          [        MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] tail,
    input logic                                         release_fire,
    input logic          [       MISS_ID_WIDTH-1:0]     release_entry,
    input logic          [       POOL_ID_WIDTH-1:0]     release_slot,
    input logic          [        HANDLE_WIDTH-1:0]     release_handle,
    input logic          [       POOL_ID_WIDTH-1:0]     pool_free_slot,
    input logic          [ RELEASE_COUNT_WIDTH-1:0]     out_count
);

  localparam int unsigned PositionWidth = POOL_ID_WIDTH + 1;

  logic [MISS_ID_WIDTH-1:0] watch;  // undriven, an arbitrary constant in the proof
  logic started_q = 1'b0;

  // Reference chains: every used slot, its entry and its position in that entry's chain
  logic [SLOTS_USED-1:0] used_q;
  logic [SLOTS_USED-1:0][MISS_ID_WIDTH-1:0] owner_q;
  logic [SLOTS_USED-1:0][PositionWidth-1:0] position_q;
  logic [ENTRIES_USED-1:0][PositionWidth-1:0] head_position_q;
  logic [ENTRIES_USED-1:0][PositionWidth-1:0] tail_position_q;  // next position to append
  logic release_late_q;
  logic [PositionWidth-1:0] used_count;
  logic [PositionWidth-1:0] watch_count;
  logic [PositionWidth+MISS_ID_WIDTH-1:0] chain_total;

  // Entry life as the flow cache sees it
  logic [ENTRIES_USED-1:0] allocated_q;
  logic [ENTRIES_USED-1:0] answered_q;
  logic [ENTRIES_USED-1:0] filled_q;

  // Reference release FIFO
  logic [1:0][HANDLE_WIDTH-1:0] fifo_q;
  logic [1:0] fifo_count_q;

  logic append_valid;
  logic [MISS_ID_WIDTH-1:0] append_entry;

  // RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ENVIRONMENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      answered_q  <= '0;
      filled_q    <= '0;
    end else begin
      if (alloc_valid) begin
        allocated_q[alloc_entry] <= 1'b1;
        answered_q[alloc_entry]  <= 1'b0;
      end
      if (resp_valid) begin
        answered_q[resp_entry] <= 1'b1;
      end
      if (fill_valid && fill_ready && (32'(fill_entry) < ENTRIES_USED)) begin
        filled_q[fill_entry] <= 1'b1;
      end
      if (free_valid) begin
        allocated_q[freed_entry] <= 1'b0;
        filled_q[freed_entry]    <= 1'b0;
      end
    end
  end

  // The flow cache allocates the offered entry, merges into an entry that has not drained,
  // and frees an entry after its fill was taken. The search answers each allocation once.
  // Entries and slots are offered lowest first, so the limits below keep the proof to the
  // first entries and slots without changing the RTL.
  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || (32'(free_entry) < ENTRIES_USED));
      assume (!(alloc_valid || merge_valid) || (32'(pool_free_slot) < SLOTS_USED));
      assume (32'(merge_entry) < ENTRIES_USED);
      assume (32'(alloc_pred) < ENTRIES_USED);
      assume (32'(resp_entry) < ENTRIES_USED);
      assume (32'(freed_entry) < ENTRIES_USED);
      assume (32'(watch) < ENTRIES_USED);
      assume (!alloc_valid || (entry_avail && (alloc_entry == free_entry) && (pool_free != '0)));
      assume (!merge_valid || (allocated_q[merge_entry] && !entry_drained[merge_entry]
          && (pool_free != '0) && !alloc_valid));
      assume (!(alloc_valid && alloc_pred_valid) || (allocated_q[alloc_pred]
          && (alloc_pred != alloc_entry)));
      assume (!resp_valid || (allocated_q[resp_entry] && !answered_q[resp_entry]
          && !(alloc_valid && (alloc_entry == resp_entry))));
      assume (!free_valid || (filled_q[freed_entry]
          && !(fill_valid && fill_ready && (fill_entry == freed_entry))));
    end
  end

  // REFERENCE CHAINS
  assign append_valid = alloc_valid || merge_valid;
  assign append_entry = alloc_valid ? alloc_entry : merge_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q          <= '0;
      head_position_q <= '0;
      tail_position_q <= '0;
      release_late_q  <= 1'b0;
    end else begin
      if (release_fire) begin
        used_q[release_slot]           <= 1'b0;
        head_position_q[release_entry] <= head_position_q[release_entry] + 1'b1;
      end
      if (append_valid) begin
        used_q[pool_free_slot]         <= 1'b1;
        tail_position_q[append_entry]  <= tail_position_q[append_entry] + 1'b1;
      end
      release_late_q <= release_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (append_valid) begin
      owner_q[pool_free_slot]    <= append_entry;
      position_q[pool_free_slot] <= tail_position_q[append_entry];
    end
  end

  always_comb begin
    used_count  = '0;
    watch_count = '0;
    chain_total = '0;
    for (int unsigned slot = 0; slot < SLOTS_USED; slot++) begin
      used_count  = used_count + PositionWidth'(used_q[slot]);
      watch_count = watch_count + PositionWidth'(used_q[slot] && (owner_q[slot] == watch));
    end
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      chain_total = chain_total + (PositionWidth + MISS_ID_WIDTH)'(chain_count[entry]);
    end
  end

  // REFERENCE RELEASE FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
    end else begin
      if (arb_valid && arb_ready) begin
        fifo_q[0] <= fifo_q[1];
      end
      if (release_fire) begin
        fifo_q[fifo_count_q-2'(arb_valid && arb_ready)] <= release_handle;
      end
      fifo_count_q <= fifo_count_q + 2'(release_fire) - 2'(arb_valid && arb_ready);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // no slot lost or taken twice
      assert (32'(pool_free) + 32'(used_count) + 32'(release_late_q) == POOL_SLOTS);
      assert (32'(chain_total) == 32'(used_count));
      assert (!append_valid || !used_q[pool_free_slot]);
      assert (!release_fire || ((32'(release_entry) < ENTRIES_USED)
          && (32'(release_slot) < SLOTS_USED)));
      assert (!fill_valid || (32'(fill_entry) < ENTRIES_USED));
      // chain count equals the slots linked to the entry
      assert (chain_count[watch] == watch_count);
      assert (chain_count[watch] == tail_position_q[watch] - head_position_q[watch]);
      assert ((chain_count[watch] == '0) || (used_q[head[watch]] && (owner_q[head[watch]] == watch)
          && (position_q[head[watch]] == head_position_q[watch])));
      assert ((chain_count[watch] == '0) || (used_q[tail[watch]] && (owner_q[tail[watch]] == watch)
          && (position_q[tail[watch]] == tail_position_q[watch] - 1'b1)));
      // a chain releases its own slots in append order
      assert (!release_fire || (used_q[release_slot] && (owner_q[release_slot] == release_entry)
          && (position_q[release_slot] == head_position_q[release_entry])));
      // the release FIFO keeps its order and its count
      assert (32'(out_count) == 32'(fifo_count_q));
      assert (arb_valid == (fifo_count_q != '0));
      assert (!arb_valid || (arb_result.handle == fifo_q[0]));
    end
  end

endmodule

bind cal_miss_tracker cal_miss_tracker_formal u_cal_miss_tracker_formal (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_valid     (cache_tracker_alloc_valid_d),
    .alloc_entry     (cache_tracker_alloc_entry_d),
    .alloc_pred_valid(cache_tracker_alloc_pred_valid_d),
    .alloc_pred      (cache_tracker_alloc_pred_d),
    .merge_valid     (cache_tracker_merge_valid_d),
    .merge_entry     (cache_tracker_merge_entry_d),
    .append_handle   (cache_tracker_handle_d),
    .entry_avail     (tracker_cache_entry_avail),
    .free_entry      (tracker_cache_free_entry),
    .pool_free       (tracker_cache_pool_free),
    .entry_drained   (tracker_cache_entry_drained),
    .fill_valid      (tracker_cache_fill_valid),
    .fill_entry      (tracker_cache_fill_entry),
    .fill_ready      (cache_tracker_fill_ready),
    .free_valid      (cache_tracker_free_valid),
    .freed_entry     (cache_tracker_free_entry),
    .resp_valid      (search_tracker_resp_valid),
    .resp_entry      (search_tracker_resp_entry),
    .arb_valid       (tracker_arb_valid),
    .arb_result      (tracker_arb_result),
    .arb_ready       (arb_tracker_ready),
    .chain_count     (chain_count_q),
    .head            (head_q),
    .tail            (tail_q),
    .release_fire    (release_fire),
    .release_entry   (release_entry_q),
    .release_slot    (release_slot),
    .release_handle  (release_handle),
    .pool_free_slot  (pool_free_slot),
    .out_count       (out_count_q)
);
