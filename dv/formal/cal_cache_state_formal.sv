// Formal harness of the way state and pseudo-LRU flops of one set, bound into cal_cache_state.
module cal_cache_state_formal
  import cal_pkg::*;
  import cal_cache_pkg::*;
#(
    parameter int unsigned WATCH_SET = 0
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   hash_cache_flush,
    input logic           [ CACHE_SET_WIDTH-1:0]                  decide_set_d,
    input logic                                                   decide_install_d,
    input logic                                                   decide_touch_d,
    input logic           [ CACHE_WAY_WIDTH-1:0]                  decide_way_d,
    input logic           [      PLRU_WIDTH-1:0]                  decide_plru_d,
    input logic                                                   fill_land,
    input logic                                                   fill_drop,
    input logic           [ CACHE_SET_WIDTH-1:0]                  fill_set,
    input logic           [ CACHE_WAY_WIDTH-1:0]                  fill_way,
    input logic                                                   scrub_invalidate,
    input logic           [ CACHE_SET_WIDTH-1:0]                  scrub_set,
    input logic           [      CACHE_WAYS-1:0]                  scrub_ways,
    // internal state
    input cal_way_state_e [1:0][CACHE_BANK_SETS-1:0][CACHE_WAYS-1:0] bank_way_state,  // odd, even
    input logic [1:0][CACHE_BANK_SETS-1:0][PLRU_WIDTH-1:0] bank_plru
);

  // The watched set is a parameter because a symbolic index keeps all 512 sets in the cone.
  localparam logic [CACHE_SET_WIDTH-1:0] Watch = CACHE_SET_WIDTH'(WATCH_SET);
  localparam logic WatchBank = Watch[0];
  localparam logic [CACHE_BANK_SET_WIDTH-1:0] WatchRow = Watch[CACHE_SET_WIDTH-1:1];
  logic started_q = 1'b0;
  cal_way_state_e [CACHE_WAYS-1:0] ways_q;  // reference state of the watched set
  cal_way_state_e [CACHE_WAYS-1:0] ways_next;
  logic [PLRU_WIDTH-1:0] plru_q;

  // RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ENVIRONMENT
  // The decision stage installs only over a way that has no fill landing now. Fills land or
  // drop on pending ways only, which is assumed for the watched set through its reference.
  always_comb begin
    if (rst_n) begin
      assume (!(fill_land && fill_drop));
      assume (!((fill_land || fill_drop) && (fill_set == Watch))
          || (ways_q[fill_way] == WAY_PENDING));
      assume (!(decide_install_d && (fill_land || fill_drop) && (decide_set_d == fill_set)
          && (decide_way_d == fill_way)));
    end
  end

  // REFERENCE SET
  // Flush clears the set, an install marks its way pending over anything else, a fill marks
  // its way valid or, when dropped, invalid, and a scrub invalidates valid ways only.
  always_comb begin
    ways_next = ways_q;
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      if (hash_cache_flush) begin
        ways_next[way] = WAY_INVALID;
      end else if (decide_install_d && (decide_set_d == Watch)
          && (decide_way_d == CACHE_WAY_WIDTH'(way))) begin
        ways_next[way] = WAY_PENDING;
      end else if (fill_land && (fill_set == Watch) && (fill_way == CACHE_WAY_WIDTH'(way))) begin
        ways_next[way] = WAY_VALID;
      end else if (fill_drop && (fill_set == Watch) && (fill_way == CACHE_WAY_WIDTH'(way))) begin
        ways_next[way] = WAY_INVALID;
      end else if (scrub_invalidate && (scrub_set == Watch) && scrub_ways[way]
          && (ways_q[way] == WAY_VALID)) begin
        ways_next[way] = WAY_INVALID;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ways_q <= {CACHE_WAYS{WAY_INVALID}};
      plru_q <= '0;
    end else begin
      ways_q <= ways_next;
      if (hash_cache_flush) begin
        plru_q <= '0;
      end else if (decide_touch_d && (decide_set_d == Watch)) begin
        plru_q <= decide_plru_d;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (bank_way_state[WatchBank][WatchRow] == ways_q);
      assert (bank_plru[WatchBank][WatchRow] == plru_q);
      for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
        assert (bank_way_state[WatchBank][WatchRow][way] != cal_way_state_e'(2'd3));
      end
    end
  end

endmodule

bind cal_cache_state cal_cache_state_formal #(
    .WATCH_SET(`CAL_FORMAL_WATCH_SET)
) u_cal_cache_state_formal (
    .clk                 (clk),
    .rst_n               (rst_n),
    .hash_cache_flush    (hash_cache_flush),
    .decide_set_d        (decide_set_d),
    .decide_install_d    (decide_install_d),
    .decide_touch_d      (decide_touch_d),
    .decide_way_d        (decide_way_d),
    .decide_plru_d       (decide_plru_d),
    .fill_land           (fill_land),
    .fill_drop           (fill_drop),
    .fill_set            (fill_set),
    .fill_way            (fill_way),
    .scrub_invalidate    (scrub_invalidate),
    .scrub_set           (scrub_set),
    .scrub_ways          (scrub_ways),
    .bank_way_state      ({g_bank[1].u_bank.way_state_q, g_bank[0].u_bank.way_state_q}),
    .bank_plru           ({g_bank[1].u_bank.plru_q, g_bank[0].u_bank.plru_q})
);
