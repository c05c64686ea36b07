// Way state and pseudo-LRU of every cache set in two banks, and the pending way count.
module cal_cache_state
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hash_cache_flush,
    // set of the header that enters D next
    input logic [CACHE_SET_WIDTH-1:0] next_head_set,
    output cal_way_state_e [CACHE_WAYS-1:0] state_ways_next,
    output logic [PLRU_WIDTH-1:0] state_plru_next,
    // decision stage updates
    input logic [CACHE_SET_WIDTH-1:0] decide_set_d,
    input logic decide_install_d,
    input logic decide_new_pending_d,  // install over a way that was not pending
    input logic decide_touch_d,
    input logic [CACHE_WAY_WIDTH-1:0] decide_way_d,
    input logic [PLRU_WIDTH-1:0] decide_plru_d,
    // fill landing or dropped as stale
    input logic fill_land,
    input logic fill_drop,
    input logic [CACHE_SET_WIDTH-1:0] fill_set,
    input logic [CACHE_WAY_WIDTH-1:0] fill_way,
    // scrub invalidation, applied to valid ways only
    input logic scrub_invalidate,
    input logic [CACHE_SET_WIDTH-1:0] scrub_set,
    input logic [CACHE_WAYS-1:0] scrub_ways,
    output logic state_no_pending
);

  localparam int unsigned Banks = 2;
  localparam int unsigned PendingWidth = $clog2(CACHE_SETS * CACHE_WAYS + 1);

  cal_way_state_e [       Banks-1:0][CACHE_WAYS-1:0] bank_ways_next;
  logic           [       Banks-1:0][PLRU_WIDTH-1:0] bank_plru_next;
  logic           [PendingWidth-1:0]                 pending_count_q;
  logic                                              count_install_q;
  logic                                              count_land_q;

  // The read serves the header entering D, so the wide mux stays off the decision path.
  assign state_ways_next = bank_ways_next[next_head_set[0]];
  assign state_plru_next = bank_plru_next[next_head_set[0]];

  // SET BANKS
  // The low set bit picks the bank, as in the way RAMs. The banks are modules of their own so
  // that each can be laid out as a block.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic decide_install_here;
    logic decide_touch_here;
    logic fill_land_here;
    logic fill_drop_here;
    logic scrub_invalidate_here;

    assign decide_install_here = decide_install_d && (decide_set_d[0] == 1'(bank));
    assign decide_touch_here = decide_touch_d && (decide_set_d[0] == 1'(bank));
    assign fill_land_here = fill_land && (fill_set[0] == 1'(bank));
    assign fill_drop_here = fill_drop && (fill_set[0] == 1'(bank));
    assign scrub_invalidate_here = scrub_invalidate && (scrub_set[0] == 1'(bank));

    cal_cache_state_bank u_bank (
        .clk             (clk),
        .rst_n           (rst_n),
        .hash_cache_flush(hash_cache_flush),
        .next_head_row   (next_head_set[CACHE_SET_WIDTH-1:1]),
        .state_ways_next (bank_ways_next[bank]),
        .state_plru_next (bank_plru_next[bank]),
        .decide_row_d    (decide_set_d[CACHE_SET_WIDTH-1:1]),
        .decide_install_d(decide_install_here),
        .decide_touch_d  (decide_touch_here),
        .decide_way_d    (decide_way_d),
        .decide_plru_d   (decide_plru_d),
        .fill_land       (fill_land_here),
        .fill_drop       (fill_drop_here),
        .fill_row        (fill_set[CACHE_SET_WIDTH-1:1]),
        .fill_way        (fill_way),
        .scrub_invalidate(scrub_invalidate_here),
        .scrub_row       (scrub_set[CACHE_SET_WIDTH-1:1]),
        .scrub_ways      (scrub_ways)
    );
  end

  // Pending way count
  // The count follows the install and landing pulses one cycle late to keep the adder off the
  // decision path. The empty flag also looks at an install still on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_install_q <= 1'b0;
      count_land_q    <= 1'b0;
    end else begin
      count_install_q <= decide_new_pending_d && !hash_cache_flush;
      count_land_q    <= (fill_land || fill_drop) && !hash_cache_flush;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count_q <= '0;
    end else if (hash_cache_flush) begin
      pending_count_q <= '0;
    end else if (count_install_q != count_land_q) begin
      pending_count_q <= count_install_q ? pending_count_q + 1'b1 : pending_count_q - 1'b1;
    end
  end

  assign state_no_pending = (pending_count_q == '0) && !count_install_q;

endmodule
