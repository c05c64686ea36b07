// Formal harness of the update controller, bound into cal_update_ctrl.
module cal_update_ctrl_formal #(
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
    input logic       controller_idle,
    // relocation search, cut from the proof in the cut task
    input logic       relocating,
    input logic       reloc_read_last,
    input logic       plan_take,
    input logic       path_advance,
    input logic       path_move
);

  logic [5:0] drain_cycle;  // undriven, an arbitrary constant in the proof
  logic started_q = 1'b0;
  logic [5:0] cycle_q;
  logic draining;
  logic [$clog2(IDLE_BOUND+1)-1:0] busy_cycles_q;

  // RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // DRAIN START
  // Traffic and commands are arbitrary until an arbitrary cycle, and the engine drains after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign draining = cycle_q >= drain_cycle;

  // ENVIRONMENT
  always_comb begin
    if (rst_n) begin
      assume (!search_update_act_grant || update_search_act_valid);
      if (draining) begin
        assume (!regs_update_cmd_valid);
        assume (parser_valid_stages == '0);
        assume (cache_valid_stages == '0);
        assume (cache_update_scrub_done);
        assume (tracker_update_epoch_busy == '0);
        assume (search_update_act_grant == update_search_act_valid);
        assume (!search_update_group_busy);
        assume (search_update_epoch_busy == '0);
        assume (search_update_generation_busy == '0);
      end
    end
  end

`ifdef CAL_FORMAL_CUT_RELOC
  // RELOCATION SEARCH
  // With the search cut, its outputs are free. It is assumed to finish its reads within eight
  // cycles and to plan at most two moves, which is what its own design bounds.
  logic [2:0] relocate_cycles_q;
  logic [1:0] moves_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relocate_cycles_q <= '0;
      moves_q           <= '0;
    end else begin
      relocate_cycles_q <= relocating ? relocate_cycles_q + 1'b1 : '0;
      if (plan_take) begin
        moves_q <= '0;
      end else if (path_advance && (moves_q != '1)) begin
        moves_q <= moves_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(relocating && (relocate_cycles_q == '1)) || reloc_read_last);
      assume (!path_move || (moves_q < 2'd2));
    end
  end

`endif
  // PROGRESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (!draining || controller_idle) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (32'(busy_cycles_q) < IDLE_BOUND);
    end
  end

endmodule

bind cal_update_ctrl cal_update_ctrl_formal u_cal_update_ctrl_formal (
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
    .controller_idle              (state_q == StateIdle),
    .relocating                   (state_q == StateRelocate),
    .reloc_read_last              (reloc_read_last),
    .plan_take                    (plan_take),
    .path_advance                 (path_advance),
    .path_move                    (path_move)
);
