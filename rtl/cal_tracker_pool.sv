// Merge pool of the miss tracker, one slot per waiting packet, linked into per-entry chains.
module cal_tracker_pool
  import cal_pkg::*;
  import cal_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // append at D
    input logic append_valid,
    input logic [HANDLE_WIDTH-1:0] append_handle,
    input logic [QUEUE_WIDTH-1:0] append_queue,
    input logic append_tag_valid,
    input cal_frag_tag_t append_tag,
    input logic link_valid,  // the new slot follows this tail slot
    input logic [POOL_ID_WIDTH-1:0] link_slot,
    output logic [POOL_ID_WIDTH-1:0] pool_free_slot,  // the slot the next append takes
    output logic [POOL_ID_WIDTH:0] pool_free_count,
    // release of a chain head
    input logic release_valid,
    input logic [POOL_ID_WIDTH-1:0] release_slot,
    output logic [HANDLE_WIDTH-1:0] release_handle,
    output logic [QUEUE_WIDTH-1:0] release_queue,
    output logic release_tag_valid,
    output cal_frag_tag_t release_tag,
    output logic [POOL_ID_WIDTH-1:0] release_link
);

  cal_pool_slot_t [   POOL_SLOTS-1:0] slot_q;
  logic           [   POOL_SLOTS-1:0] used_q;
  logic           [   POOL_SLOTS-1:0] append_bit;
  logic           [   POOL_SLOTS-1:0] release_bit;
  logic                               offer_valid_q;
  logic           [   POOL_SLOTS-1:0] offer_bit;
  logic           [   POOL_SLOTS-1:0] other_request;
  logic                               other_valid;
  // Only the index of the next slot is used.
  // verilator lint_off UNUSEDSIGNAL
  logic           [   POOL_SLOTS-1:0] other_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic           [POOL_ID_WIDTH-1:0] other_index;
  logic                               offer_enable;
  logic                               release_q;
  logic                               count_enable;

  // SLOT STORAGE
  // Payloads are qualified by the used bits, so they carry no reset.
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < POOL_SLOTS; slot++) begin
      if (append_valid && (pool_free_slot == POOL_ID_WIDTH'(slot))) begin
        slot_q[slot].handle <= append_handle;
        slot_q[slot].rss_queue <= append_queue;
        slot_q[slot].frag_tag_valid <= append_tag_valid;
        slot_q[slot].frag_tag <= append_tag;
      end
      if (link_valid && (link_slot == POOL_ID_WIDTH'(slot))) begin
        slot_q[slot].link <= pool_free_slot;
      end
    end
  end

  assign release_handle = slot_q[release_slot].handle;
  assign release_queue = slot_q[release_slot].rss_queue;
  assign release_tag_valid = slot_q[release_slot].frag_tag_valid;
  assign release_tag = slot_q[release_slot].frag_tag;
  assign release_link = slot_q[release_slot].link;

  // USED SLOTS
  assign append_bit = POOL_SLOTS'(append_valid) << pool_free_slot;
  assign release_bit = POOL_SLOTS'(release_valid) << release_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (append_valid || release_valid) begin
      used_q <= (used_q | append_bit) & ~release_bit;
    end
  end

  // OFFERED SLOT
  // The next slot is picked from registered state only, so the late append from D just selects
  // it. A slot released now is picked and counted from the cycle after next, which keeps the
  // count from ever exceeding what the offered slot can cover.
  assign offer_bit     = POOL_SLOTS'(offer_valid_q) << pool_free_slot;
  assign other_request = ~used_q & ~offer_bit;
  assign offer_enable  = append_valid || !offer_valid_q;

  cal_tracker_pick #(
      .WIDTH(POOL_SLOTS)
  ) u_other_pick (
      .request   (other_request),
      .pick_valid(other_valid),
      .pick_grant(other_grant),
      .pick_index(other_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q  <= 1'b1;
      pool_free_slot <= '0;
    end else if (offer_enable) begin
      offer_valid_q  <= other_valid;
      pool_free_slot <= other_index;
    end
  end

  // FREE COUNT
  assign count_enable = append_valid || release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else if (release_valid || release_q) begin
      release_q <= release_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free_count <= (POOL_ID_WIDTH + 1)'(POOL_SLOTS);
    end else if (count_enable) begin
      pool_free_count <= pool_free_count - (POOL_ID_WIDTH + 1)'(append_valid)
          + (POOL_ID_WIDTH + 1)'(release_q);
    end
  end

endmodule
