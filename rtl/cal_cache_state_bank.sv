// Way state and tree pseudo-LRU flops of the cache sets of one bank.
module cal_cache_state_bank
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hash_cache_flush,
    // row of the header that enters D next
    input logic [CACHE_BANK_SET_WIDTH-1:0] next_head_row,
    output cal_way_state_e [CACHE_WAYS-1:0] state_ways_next,
    output logic [PLRU_WIDTH-1:0] state_plru_next,
    // decision stage updates, valid only for a set of this bank
    input logic [CACHE_BANK_SET_WIDTH-1:0] decide_row_d,
    input logic decide_install_d,
    input logic decide_touch_d,
    input logic [CACHE_WAY_WIDTH-1:0] decide_way_d,
    input logic [PLRU_WIDTH-1:0] decide_plru_d,
    // fill landing or dropped as stale
    input logic fill_land,
    input logic fill_drop,
    input logic [CACHE_BANK_SET_WIDTH-1:0] fill_row,
    input logic [CACHE_WAY_WIDTH-1:0] fill_way,
    // scrub invalidation, applied to valid ways only
    input logic scrub_invalidate,
    input logic [CACHE_BANK_SET_WIDTH-1:0] scrub_row,
    input logic [CACHE_WAYS-1:0] scrub_ways
);

  cal_way_state_e [CACHE_BANK_SETS-1:0][CACHE_WAYS-1:0] way_state_q;
  cal_way_state_e [CACHE_BANK_SETS-1:0][CACHE_WAYS-1:0] state_next;
  logic           [CACHE_BANK_SETS-1:0][PLRU_WIDTH-1:0] plru_q;
  logic           [CACHE_BANK_SETS-1:0]                 decide_here;
  logic           [CACHE_BANK_SETS-1:0]                 fill_here;
  logic           [CACHE_BANK_SETS-1:0]                 drop_here;
  logic           [CACHE_BANK_SETS-1:0]                 scrub_here;
  logic           [CACHE_BANK_SETS-1:0]                 state_enable;

  assign state_ways_next = way_state_q[next_head_row];
  assign state_plru_next = plru_q[next_head_row];

  // PER SET STATE
  // Rows are built by procedural loops, not a generate loop, because the synthesis frontend
  // writes a genvar of a black-box module as a parameter of its instance, which the layout
  // flow's netlist reader refuses.
  always_comb begin
    for (int unsigned row = 0; row < CACHE_BANK_SETS; row++) begin
      decide_here[row] = decide_row_d == CACHE_BANK_SET_WIDTH'(row);
      fill_here[row] = fill_land && (fill_row == CACHE_BANK_SET_WIDTH'(row));
      drop_here[row] = fill_drop && (fill_row == CACHE_BANK_SET_WIDTH'(row));
      scrub_here[row] = scrub_invalidate && (scrub_row == CACHE_BANK_SET_WIDTH'(row));
      state_enable[row] = hash_cache_flush || fill_here[row] || drop_here[row] || scrub_here[row]
          || (decide_install_d && decide_here[row]);

      // An install decided in the same cycle wins over a fill or an invalidation of its way.
      state_next[row] = way_state_q[row];
      if (fill_here[row]) begin
        state_next[row][fill_way] = WAY_VALID;
      end
      if (drop_here[row]) begin
        state_next[row][fill_way] = WAY_INVALID;
      end
      if (scrub_here[row]) begin
        for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
          if (scrub_ways[way] && (way_state_q[row][way] == WAY_VALID)) begin
            state_next[row][way] = WAY_INVALID;
          end
        end
      end
      if (decide_install_d && decide_here[row]) begin
        state_next[row][decide_way_d] = WAY_PENDING;
      end
      if (hash_cache_flush) begin
        state_next[row] = {CACHE_WAYS{WAY_INVALID}};
      end
    end
  end

  // FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_state_q <= {(CACHE_BANK_SETS * CACHE_WAYS) {WAY_INVALID}};
    end else begin
      for (int unsigned row = 0; row < CACHE_BANK_SETS; row++) begin
        if (state_enable[row]) begin
          way_state_q[row] <= state_next[row];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_q <= '0;
    end else begin
      for (int unsigned row = 0; row < CACHE_BANK_SETS; row++) begin
        if (hash_cache_flush) begin
          plru_q[row] <= '0;
        end else if (decide_touch_d && decide_here[row]) begin
          plru_q[row] <= decide_plru_d;
        end
      end
    end
  end

endmodule
