// Queue and context checks of the probe engine.
module cal_search_probe_sva
  import cal_pkg::*;
  import cal_search_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      req_valid,
    input logic                                                      queue_pop,
    input logic [         MISS_ID_WIDTH:0]                           queue_count_q,
    input logic                                                      issue_valid,
    input logic [     SEARCH_CONTEXTS-1:0]                           ctx_work,
    input logic [     SEARCH_CONTEXTS-1:0]                           ctx_done,
    input logic                                                      alloc_valid,
    input logic [SEARCH_CONTEXT_WIDTH-1:0]                           alloc_ctx,
    input logic                                                      issue_hold,
    input logic [SEARCH_CONTEXT_WIDTH-1:0]                           issue_ctx,
    input logic [     SEARCH_CONTEXTS-1:0]                           ctx_active_q,
    input logic [     SEARCH_CONTEXTS-1:0][PROBE_INFLIGHT_WIDTH-1:0] ctx_inflight_q,
    input logic                                                      p3_valid,
    input logic [SEARCH_CONTEXT_WIDTH-1:0]                           p3_ctx,
    input logic                                                      resp_valid_q,
    input logic [                     1:0][  SEARCH_COUNT_WIDTH-1:0] epoch_count_q,
    input logic [                     1:0][  SEARCH_COUNT_WIDTH-1:0] generation_count_q,
    input logic                                                      resp_epoch,
    input logic                                                      resp_generation
);

  localparam int unsigned InflightMax = 4;

  logic [SEARCH_CONTEXTS-1:0] inflight_over;

  always_comb begin
    for (int unsigned ctx = 0; ctx < SEARCH_CONTEXTS; ctx++) begin
      inflight_over[ctx] = (32'(ctx_inflight_q[ctx]) > InflightMax);
    end
  end

  // QUEUE
  probe_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (32'(queue_count_q) < MISS_ENTRIES))
  else $error("%m: request queue overflow");

  probe_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> (queue_count_q != '0))
  else $error("%m: request queue underflow");

  // CONTEXTS
  probe_issue_respects_hold :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !issue_hold)
  else $error("%m: probe issued under hold");

  probe_issue_active_context :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> ctx_active_q[issue_ctx])
  else $error("%m: probe issued for an idle context");

  probe_work_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_work & ctx_done) == '0)
  else $error("%m: a context asks to issue and to complete at once");

  probe_alloc_free_context :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !ctx_active_q[alloc_ctx])
  else $error("%m: search allocated to a busy context");

  probe_apply_active_context :
  assert property (@(posedge clk) disable iff (!rst_n) p3_valid |-> ctx_active_q[p3_ctx])
  else $error("%m: probe result for an idle context");

  probe_inflight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_over == '0)
  else $error("%m: more probes in flight than pipeline stages");

  // COUNTS
  probe_epoch_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    resp_valid_q |-> ((epoch_count_q[resp_epoch] != '0) &&
                      (generation_count_q[resp_generation] != '0)))
  else $error("%m: response without a counted search");

endmodule

bind cal_search_probe cal_search_probe_sva u_cal_search_probe_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .req_valid         (req_valid),
    .queue_pop         (queue_pop),
    .queue_count_q     (queue_count_q),
    .issue_valid       (issue_valid),
    .ctx_work          (ctx_work),
    .ctx_done          (ctx_done),
    .alloc_valid       (alloc_valid),
    .alloc_ctx         (alloc_ctx),
    .issue_hold        (issue_hold),
    .issue_ctx         (issue_ctx),
    .ctx_active_q      (ctx_active_q),
    .ctx_inflight_q    (ctx_inflight_q),
    .p3_valid          (p3_valid),
    .p3_ctx            (p3_ctx),
    .resp_valid_q      (resp_valid_q),
    .epoch_count_q     (epoch_count_q),
    .generation_count_q(generation_count_q),
    .resp_epoch        (resp_request_q.epoch),
    .resp_generation   (resp_request_q.generation)
);
