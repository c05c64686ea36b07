// Bound checks of every set's way state and pseudo-LRU against a reference of the update rules.
module cal_cache_state_ref_sva
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  hash_cache_flush,
    input logic           [CACHE_SET_WIDTH-1:0]                  decide_set_d,
    input logic                                                  decide_install_d,
    input logic                                                  decide_touch_d,
    input logic           [CACHE_WAY_WIDTH-1:0]                  decide_way_d,
    input logic           [     PLRU_WIDTH-1:0]                  decide_plru_d,
    input logic                                                  fill_land,
    input logic                                                  fill_drop,
    input logic           [CACHE_SET_WIDTH-1:0]                  fill_set,
    input logic           [CACHE_WAY_WIDTH-1:0]                  fill_way,
    input logic                                                  scrub_invalidate,
    input logic           [CACHE_SET_WIDTH-1:0]                  scrub_set,
    input logic           [     CACHE_WAYS-1:0]                  scrub_ways,
    input cal_way_state_e [1:0][CACHE_BANK_SETS-1:0][CACHE_WAYS-1:0] bank_way_state,  // odd, even
    input logic [1:0][CACHE_BANK_SETS-1:0][PLRU_WIDTH-1:0] bank_plru
);

  cal_way_state_e [CACHE_SETS-1:0][CACHE_WAYS-1:0] way_state;
  logic [CACHE_SETS-1:0][PLRU_WIDTH-1:0] plru;

  cal_way_state_e [CACHE_SETS-1:0][CACHE_WAYS-1:0] ways_q;
  logic [CACHE_SETS-1:0][PLRU_WIDTH-1:0] plru_q;

  // SET VIEW
  // The low set bit picks the bank and the others the row
  always_comb begin
    for (int unsigned set = 0; set < CACHE_SETS; set++) begin
      way_state[set] = bank_way_state[set%2][set/2];
      plru[set] = bank_plru[set%2][set/2];
    end
  end

  // REFERENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ways_q <= {(CACHE_SETS * CACHE_WAYS) {WAY_INVALID}};
      plru_q <= '0;
    end else if (hash_cache_flush) begin
      ways_q <= {(CACHE_SETS * CACHE_WAYS) {WAY_INVALID}};
      plru_q <= '0;
    end else begin
      if (scrub_invalidate) begin
        for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
          if (scrub_ways[way] && (ways_q[scrub_set][way] == WAY_VALID)) begin
            ways_q[scrub_set][way] <= WAY_INVALID;
          end
        end
      end
      if (fill_drop) begin
        ways_q[fill_set][fill_way] <= WAY_INVALID;
      end
      if (fill_land) begin
        ways_q[fill_set][fill_way] <= WAY_VALID;
      end
      if (decide_install_d) begin
        ways_q[decide_set_d][decide_way_d] <= WAY_PENDING;
      end
      if (decide_touch_d) begin
        plru_q[decide_set_d] <= decide_plru_d;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  state_ways_agree :
  assert property (way_state == ways_q)
  else $error("%m: way state differs from the update rules");

  state_plru_agree :
  assert property (plru == plru_q)
  else $error("%m: pseudo-LRU differs from the update rules");

endmodule

bind cal_cache_state cal_cache_state_ref_sva u_cal_cache_state_ref_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .hash_cache_flush(hash_cache_flush),
    .decide_set_d    (decide_set_d),
    .decide_install_d(decide_install_d),
    .decide_touch_d  (decide_touch_d),
    .decide_way_d    (decide_way_d),
    .decide_plru_d   (decide_plru_d),
    .fill_land       (fill_land),
    .fill_drop       (fill_drop),
    .fill_set        (fill_set),
    .fill_way        (fill_way),
    .scrub_invalidate(scrub_invalidate),
    .scrub_set       (scrub_set),
    .scrub_ways      (scrub_ways),
    .bank_way_state  ({g_bank[1].u_bank.way_state_q, g_bank[0].u_bank.way_state_q}),
    .bank_plru       ({g_bank[1].u_bank.plru_q, g_bank[0].u_bank.plru_q})
);
