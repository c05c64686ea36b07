// Bound checks of the merge pool against a reference of its used slots and links.
module cal_tracker_pool_sva
  import cal_pkg::*;
  import cal_tracker_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    append_valid,
    input logic                                    link_valid,
    input logic           [POOL_ID_WIDTH-1:0]      link_slot,
    input logic           [POOL_ID_WIDTH-1:0]      pool_free_slot,
    input logic           [  POOL_ID_WIDTH:0]      pool_free_count,
    input logic                                    release_valid,
    input logic           [POOL_ID_WIDTH-1:0]      release_slot,
    input logic           [POOL_ID_WIDTH-1:0]      release_link,
    input cal_pool_slot_t [   POOL_SLOTS-1:0]      slot_q,
    input logic           [   POOL_SLOTS-1:0]      pool_used,
    input logic                                    offer_valid_q,
    input logic                                    release_q
);

  logic [POOL_SLOTS-1:0]                    used_q;
  logic [POOL_SLOTS-1:0]                    linked_q;
  logic [POOL_SLOTS-1:0][POOL_ID_WIDTH-1:0] link_q;
  logic                                     release_late_q;
  logic [   POOL_ID_WIDTH:0]                used_count;
  logic [   POOL_SLOTS-1:0]                 links_agree;

  // REFERENCE POOL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q         <= '0;
      linked_q       <= '0;
      release_late_q <= 1'b0;
    end else begin
      if (release_valid) begin
        used_q[release_slot]   <= 1'b0;
        linked_q[release_slot] <= 1'b0;
      end
      if (append_valid) begin
        used_q[pool_free_slot]   <= 1'b1;
        linked_q[pool_free_slot] <= 1'b0;
      end
      if (link_valid) begin
        linked_q[link_slot] <= 1'b1;
      end
      release_late_q <= release_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid) begin
      link_q[link_slot] <= pool_free_slot;
    end
  end

  always_comb begin
    used_count = '0;
    for (int unsigned slot = 0; slot < POOL_SLOTS; slot++) begin
      used_count = used_count + (POOL_ID_WIDTH + 1)'(used_q[slot]);
      links_agree[slot] = !linked_q[slot] || (slot_q[slot].link == link_q[slot]);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // TRACKER SIDE
  pool_append_counted :
  assert property (append_valid |-> (pool_free_count != '0))
  else $error("%m: append with no free slot counted");

  pool_link_behind_tail :
  assert property (link_valid |-> (append_valid && used_q[link_slot] && !linked_q[link_slot]))
  else $error("%m: link behind a slot that is free or already linked");

  pool_release_used :
  assert property (release_valid |-> used_q[release_slot])
  else $error("%m: release of a free slot");

  // POOL
  pool_offer_free :
  assert property ((pool_free_count != '0) |-> (offer_valid_q && !used_q[pool_free_slot]))
  else $error("%m: offered slot is in use");

  pool_count_exact :
  assert property (32'(pool_free_count) + 32'(used_count) + 32'(release_late_q) == POOL_SLOTS)
  else $error("%m: free count %0d with %0d used slots", pool_free_count, used_count);

  pool_used_agree :
  assert property (pool_used == used_q)
  else $error("%m: used slots differ from the reference");

  pool_release_delay :
  assert property (release_q == release_late_q)
  else $error("%m: release count delay lost");

  pool_links_agree :
  assert property (&links_agree)
  else $error("%m: stored link differs from the reference");

  pool_release_link :
  assert property ((release_valid && linked_q[release_slot]) |->
      (release_link == link_q[release_slot]))
  else $error("%m: released slot names a wrong successor");

endmodule

bind cal_tracker_pool cal_tracker_pool_sva u_cal_tracker_pool_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .append_valid   (append_valid),
    .link_valid     (link_valid),
    .link_slot      (link_slot),
    .pool_free_slot (pool_free_slot),
    .pool_free_count(pool_free_count),
    .release_valid  (release_valid),
    .release_slot   (release_slot),
    .release_link   (release_link),
    .slot_q         (slot_q),
    .pool_used      (used_q),
    .offer_valid_q  (offer_valid_q),
    .release_q      (release_q)
);
