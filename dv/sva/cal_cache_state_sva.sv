// Bound checks of the way state flops.
module cal_cache_state_sva
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 hash_cache_flush,
    input logic                                 decide_install_d,
    input logic                                 decide_new_pending_d,
    input logic                                 fill_drop,
    input logic           [CACHE_WAY_WIDTH-1:0] decide_way_d,
    input cal_way_state_e                       decide_even_state,
    input cal_way_state_e                       decide_odd_state,
    input logic                                 fill_land,
    input logic           [CACHE_SET_WIDTH-1:0] fill_set,
    input logic           [CACHE_WAY_WIDTH-1:0] fill_way,
    input logic           [CACHE_SET_WIDTH-1:0] decide_set_d,
    input cal_way_state_e                       fill_even_state,
    input cal_way_state_e                       fill_odd_state
);

  cal_way_state_e decide_way_state;
  cal_way_state_e fill_way_state;

  assign decide_way_state = decide_set_d[0] ? decide_odd_state : decide_even_state;
  assign fill_way_state   = fill_set[0] ? fill_odd_state : fill_even_state;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); state_fill_lands_on_pending :
  assert property ((fill_land && !hash_cache_flush) |-> (fill_way_state == WAY_PENDING))
  else $error("%m: fill landed on a way that is not pending");

  state_drop_on_pending :
  assert property ((fill_drop && !hash_cache_flush) |-> (fill_way_state == WAY_PENDING))
  else $error("%m: dropped fill on a way that is not pending");

  state_install_not_pending :
  assert property (decide_install_d |-> ((decide_way_state != WAY_PENDING) == decide_new_pending_d))
  else $error("%m: install and its pending count disagree on the way state");

  state_install_fill_apart :
  assert property ((decide_install_d && (fill_land || fill_drop)) |->
      !((decide_set_d == fill_set) && (decide_way_d == fill_way)))
  else $error("%m: install and fill of one way in one cycle");

  state_encoding_known :
  assert property (decide_install_d |-> (decide_way_state != cal_way_state_e'(2'd3)))
  else $error("%m: unused way state encoding");

endmodule

bind cal_cache_state cal_cache_state_sva u_cal_cache_state_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .hash_cache_flush    (hash_cache_flush),
    .decide_install_d    (decide_install_d),
    .decide_new_pending_d(decide_new_pending_d),
    .fill_drop           (fill_drop),
    .decide_way_d        (decide_way_d),
    .decide_even_state   (g_bank[0].u_bank.way_state_q[decide_set_d>>1][decide_way_d]),
    .decide_odd_state    (g_bank[1].u_bank.way_state_q[decide_set_d>>1][decide_way_d]),
    .fill_land           (fill_land),
    .fill_set            (fill_set),
    .fill_way            (fill_way),
    .decide_set_d        (decide_set_d),
    .fill_even_state     (g_bank[0].u_bank.way_state_q[fill_set>>1][fill_way]),
    .fill_odd_state      (g_bank[1].u_bank.way_state_q[fill_set>>1][fill_way])
);
