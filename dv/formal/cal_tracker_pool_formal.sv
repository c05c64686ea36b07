// Formal harness of the merge pool, bound into cal_tracker_pool.
module cal_tracker_pool_formal
  import cal_pkg::*;
  import cal_tracker_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     append_valid,
    input logic                     link_valid,
    input logic [POOL_ID_WIDTH-1:0] link_slot,
    input logic [POOL_ID_WIDTH-1:0] pool_free_slot,
    input logic [  POOL_ID_WIDTH:0] pool_free_count,
    input logic                     release_valid,
    input logic [POOL_ID_WIDTH-1:0] release_slot,
    input logic [POOL_ID_WIDTH-1:0] release_link,
    // internal state
    input cal_pool_slot_t [POOL_SLOTS-1:0] slot_q,
    input logic [POOL_SLOTS-1:0] pool_used,
    input logic offer_valid_q,
    input logic release_q
);

`ifdef CAL_FORMAL_POOL_SLOTS
  localparam int unsigned SlotsUsed = `CAL_FORMAL_POOL_SLOTS;
`else
  localparam int unsigned SlotsUsed = POOL_SLOTS;
`endif

  logic                                     started_q = 1'b0;
  logic [POOL_SLOTS-1:0]                    used_q;  // slots holding a packet
  logic [POOL_SLOTS-1:0]                    linked_q;  // slots with a successor
  logic [POOL_SLOTS-1:0][POOL_ID_WIDTH-1:0] link_q;
  logic                                     release_late_q;
  logic [  POOL_ID_WIDTH:0]                 used_count;

  // RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // REFERENCE POOL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q         <= '0;
      linked_q       <= '0;
      release_late_q <= 1'b0;
    end else begin
      for (int unsigned slot = 0; slot < POOL_SLOTS; slot++) begin
        if (release_valid && (release_slot == POOL_ID_WIDTH'(slot))) begin
          used_q[slot]   <= 1'b0;
          linked_q[slot] <= 1'b0;
        end
        if (append_valid && (pool_free_slot == POOL_ID_WIDTH'(slot))) begin
          used_q[slot]   <= 1'b1;
          linked_q[slot] <= 1'b0;
        end
        if (link_valid && (link_slot == POOL_ID_WIDTH'(slot))) begin
          linked_q[slot] <= 1'b1;
        end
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
    end
  end

  // ENVIRONMENT
  // The tracker appends only while a slot is counted free, links only behind a used tail that
  // has no successor yet, and releases only used slots. Slots are offered lowest first, so
  // appending only while a slot below SlotsUsed is offered keeps the proof to those slots.
  always_comb begin
    if (rst_n) begin
      assume (!append_valid || (pool_free_count != '0));
      assume (!append_valid || (32'(pool_free_slot) < SlotsUsed));
      assume (!link_valid || (append_valid && used_q[link_slot] && !linked_q[link_slot]));
      assume (!release_valid || used_q[release_slot]);
      assume (!(link_valid && release_valid && (link_slot == release_slot)));
    end
  end

  // PROPERTIES
  // A release is counted one cycle after its used bit clears.
  always_comb begin
    if (rst_n) begin
      assert ((pool_free_count == '0) || !used_q[pool_free_slot]);
      assert (32'(pool_free_count) + 32'(used_count) + 32'(release_late_q) == POOL_SLOTS);
      assert (!(release_valid && linked_q[release_slot]) || (release_link == link_q[release_slot]));
    end
  end

  // Internal state agrees with the reference, which makes the properties inductive
  always_comb begin
    if (rst_n) begin
      assert (pool_used == used_q);
      assert (release_q == release_late_q);
      assert ((pool_free_count == '0) || offer_valid_q);
      assert (!offer_valid_q || !used_q[pool_free_slot]);
      for (int unsigned slot = 0; slot < POOL_SLOTS; slot++) begin
        assert (!linked_q[slot] || (slot_q[slot].link == link_q[slot]));
      end
    end
  end

endmodule

bind cal_tracker_pool cal_tracker_pool_formal u_cal_tracker_pool_formal (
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
