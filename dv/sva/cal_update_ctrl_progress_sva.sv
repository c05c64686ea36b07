// Bound check that the update controller returns to idle once the engine has drained.
module cal_update_ctrl_progress_sva #(
    parameter int unsigned IDLE_BOUND = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic       regs_update_cmd_valid,
    input logic [7:0] parser_valid_stages,
    input logic [2:0] cache_valid_stages,
    input logic       cache_update_scrub_done,
    input logic [1:0] tracker_update_epoch_busy,
    input logic       search_update_act_grant,
    input logic       update_search_act_valid,
    input logic       search_update_group_busy,
    input logic [1:0] search_update_epoch_busy,
    input logic [1:0] search_update_generation_busy,
    input logic       controller_idle
);

  logic drained;
  logic [$clog2(IDLE_BOUND+1)-1:0] busy_cycles_q;

  assign drained = !regs_update_cmd_valid && (parser_valid_stages == '0)
      && (cache_valid_stages == '0) && cache_update_scrub_done && (tracker_update_epoch_busy == '0)
      && (search_update_act_grant == update_search_act_valid) && !search_update_group_busy
      && (search_update_epoch_busy == '0) && (search_update_generation_busy == '0);

  // Busy cycles in an unbroken drained stretch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (!drained || controller_idle) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  update_grant_requested :
  assert property (search_update_act_grant |-> update_search_act_valid)
  else $error("%m: action RAM grant without a request");

  update_idle_when_drained :
  assert property (32'(busy_cycles_q) < IDLE_BOUND)
  else $error("%m: controller busy %0d cycles with the engine drained", busy_cycles_q);

endmodule

bind cal_update_ctrl cal_update_ctrl_progress_sva u_cal_update_ctrl_progress_sva (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .regs_update_cmd_valid        (regs_update_cmd_valid),
    .parser_valid_stages          (parser_valid_stages),
    .cache_valid_stages           (cache_valid_stages),
    .cache_update_scrub_done      (cache_update_scrub_done),
    .tracker_update_epoch_busy    (tracker_update_epoch_busy),
    .search_update_act_grant      (search_update_act_grant),
    .update_search_act_valid      (update_search_act_valid),
    .search_update_group_busy     (search_update_group_busy),
    .search_update_epoch_busy     (search_update_epoch_busy),
    .search_update_generation_busy(search_update_generation_busy),
    .controller_idle              (state_q == StateIdle)
);
