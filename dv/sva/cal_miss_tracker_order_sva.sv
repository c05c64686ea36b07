// Bound checks of chain membership, release order and the release FIFO against a reference.
module cal_miss_tracker_order_sva
  import cal_pkg::*;
  import cal_tracker_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  append_valid,
    input logic        [      MISS_ID_WIDTH-1:0]                 append_entry,
    input logic        [      POOL_ID_WIDTH-1:0]                 pool_free_slot,
    input logic        [        POOL_ID_WIDTH:0]                 pool_free,
    input logic        [       MISS_ENTRIES-1:0][POOL_ID_WIDTH:0] chain_count,
    input logic        [       MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] head,
    input logic        [       MISS_ENTRIES-1:0][POOL_ID_WIDTH-1:0] tail,
    input logic                                                  release_fire,
    input logic        [      MISS_ID_WIDTH-1:0]                 release_entry,
    input logic        [      POOL_ID_WIDTH-1:0]                 release_slot,
    input logic        [       HANDLE_WIDTH-1:0]                 release_handle,
    input logic        [RELEASE_COUNT_WIDTH-1:0]                 out_count,
    input logic                                                  arb_valid,
    input cal_result_t                                           arb_result,
    input logic                                                  arb_ready
);

  localparam int unsigned PositionWidth = POOL_ID_WIDTH + 1;

  logic [  POOL_SLOTS-1:0]                    used_q;
  logic [  POOL_SLOTS-1:0][MISS_ID_WIDTH-1:0] owner_q;
  logic [  POOL_SLOTS-1:0][PositionWidth-1:0] position_q;
  logic [MISS_ENTRIES-1:0][PositionWidth-1:0] head_position_q;
  logic [MISS_ENTRIES-1:0][PositionWidth-1:0] tail_position_q;
  logic                                       release_late_q;
  logic [PositionWidth-1:0]                   used_count;
  logic [MISS_ENTRIES-1:0][PositionWidth-1:0] owned_count;
  logic [MISS_ENTRIES-1:0]                    chains_agree;
  logic [1:0][HANDLE_WIDTH-1:0]               fifo_q;
  logic [1:0]                                 fifo_count_q;
  logic                                       pop;

  // REFERENCE CHAINS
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
        used_q[pool_free_slot]        <= 1'b1;
        tail_position_q[append_entry] <= tail_position_q[append_entry] + 1'b1;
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
    owned_count = '0;
    for (int unsigned slot = 0; slot < POOL_SLOTS; slot++) begin
      used_count = used_count + PositionWidth'(used_q[slot]);
      if (used_q[slot]) begin
        owned_count[owner_q[slot]] = owned_count[owner_q[slot]] + 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < MISS_ENTRIES; entry++) begin
      chains_agree[entry] = (chain_count[entry] == owned_count[entry])
          && (chain_count[entry] == tail_position_q[entry] - head_position_q[entry])
          && ((chain_count[entry] == '0) || (used_q[head[entry]]
          && (owner_q[head[entry]] == MISS_ID_WIDTH'(entry))
          && (position_q[head[entry]] == head_position_q[entry]) && used_q[tail[entry]]
          && (owner_q[tail[entry]] == MISS_ID_WIDTH'(entry))
          && (position_q[tail[entry]] == tail_position_q[entry] - 1'b1)));
    end
  end

  // REFERENCE RELEASE FIFO
  assign pop = arb_valid && arb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
    end else begin
      if (pop) begin
        fifo_q[0] <= fifo_q[1];
      end
      if (release_fire) begin
        fifo_q[fifo_count_q-2'(pop)] <= release_handle;
      end
      fifo_count_q <= fifo_count_q + 2'(release_fire) - 2'(pop);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  order_slots_conserved :
  assert property (32'(pool_free) + 32'(used_count) + 32'(release_late_q) == POOL_SLOTS)
  else $error("%m: %0d free and %0d used slots", pool_free, used_count);

  order_append_free_slot :
  assert property (append_valid |-> !used_q[pool_free_slot])
  else $error("%m: append into a used slot");

  order_chains_agree :
  assert property (&chains_agree)
  else $error("%m: chain count, head or tail differs from the linked slots");

  order_release_head :
  assert property (release_fire |-> (used_q[release_slot] && (owner_q[release_slot] ==
      release_entry) && (position_q[release_slot] == head_position_q[release_entry])))
  else $error("%m: release out of append order");

  order_fifo_count :
  assert property (32'(out_count) == 32'(fifo_count_q))
  else $error("%m: release FIFO count differs from the reference");

  order_fifo_head :
  assert property (arb_valid |-> (arb_result.handle == fifo_q[0]))
  else $error("%m: release FIFO out of order");

endmodule

bind cal_miss_tracker cal_miss_tracker_order_sva u_cal_miss_tracker_order_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .append_valid  (append_valid),
    .append_entry  (append_entry),
    .pool_free_slot(pool_free_slot),
    .pool_free     (tracker_cache_pool_free),
    .chain_count   (chain_count_q),
    .head          (head_q),
    .tail          (tail_q),
    .release_fire  (release_fire),
    .release_entry (release_entry_q),
    .release_slot  (release_slot),
    .release_handle(release_handle),
    .out_count     (out_count_q),
    .arb_valid     (tracker_arb_valid),
    .arb_result    (tracker_arb_result),
    .arb_ready     (arb_tracker_ready)
);
