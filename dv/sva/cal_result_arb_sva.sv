// Bound checks of the result port, the source handshakes, the pipeline FIFO and write-backs.
module cal_result_arb_sva
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   res_valid,
    input logic                                   res_ready,
    input cal_result_t                            res_result,
    input logic                                   tracker_arb_valid,
    input logic                                   tracker_arb_tag_valid,
    input logic                                   arb_tracker_ready,
    input logic                                   frag_arb_release_valid,
    input logic                                   arb_frag_release_ready,
    input logic                                   cache_arb_valid_s10,
    input logic                                   frag_arb_valid_s10,
    input logic                                   arb_cache_full,
    input logic                                   arb_frag_wb_valid,
    input logic                                   frag_arb_wb_ready,
    input logic        [ARB_FIFO_COUNT_WIDTH-1:0] fifo_count,
    input logic                                   fifo_push,
    input logic                                   take_tracker,
    input logic                                   take_release,
    input logic                                   take_queued,
    input logic                                   take_direct,
    input logic                                   queue_tag_valid,
    input logic                                   pipe_tag_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic port_free;
  logic pipe_valid;

  assign port_free  = !res_valid || res_ready;
  assign pipe_valid = cache_arb_valid_s10 || frag_arb_valid_s10;

  // PORT
  arb_result_held :
  assert property ((res_valid && !res_ready) |=> (res_valid && $stable(res_result)))
  else $error("%m: result dropped or changed while the port was blocked");

  arb_one_source :
  assert property ($onehot0({take_tracker, take_release, take_queued, take_direct}))
  else $error("%m: two results loaded into the port in one cycle");

  arb_load_when_free :
  assert property ((take_tracker || take_release || take_queued || take_direct) |-> port_free)
  else $error("%m: port loaded while it holds a result");

  // NOTHING LOST OR DUPLICATED
  // Every S10 result is either loaded at once or queued, never both and never neither.
  arb_pipe_taken_or_queued :
  assert property (pipe_valid |-> (take_direct != fifo_push))
  else $error("%m: pipeline result lost or duplicated");

  arb_no_push_without_result :
  assert property (!pipe_valid |-> (!fifo_push && !take_direct))
  else $error("%m: pipeline FIFO written without a result");

  arb_s10_exclusive :
  assert property (!(cache_arb_valid_s10 && frag_arb_valid_s10))
  else $error("%m: cache and fragment table results of one header");

  arb_fifo_bound :
  assert property (fifo_count <= ARB_FIFO_COUNT_WIDTH'(ARB_FIFO_DEPTH))
  else $error("%m: pipeline FIFO overflow");

  arb_fifo_no_push_when_full :
  assert property ((fifo_count == ARB_FIFO_COUNT_WIDTH'(ARB_FIFO_DEPTH)) |-> !pipe_valid)
  else $error("%m: pipeline result arrived at a full FIFO");

  arb_full_stops_results :
  assert property (arb_cache_full |=> !pipe_valid)
  else $error("%m: pipeline result issued after the full flag");

  // ORDER
  // A pipeline result reaches the port in the next cycle when nothing is ahead of it.
  arb_direct_when_free :
  assert property ((pipe_valid && port_free && !tracker_arb_valid && !frag_arb_release_valid
      && (fifo_count == '0) && !(pipe_tag_valid && !frag_arb_wb_ready)) |-> take_direct)
  else $error("%m: free port not used by the pipeline result");

  arb_tracker_first :
  assert property (tracker_arb_valid |-> !(take_release || take_queued || take_direct))
  else $error("%m: a result passed a released miss result");

  arb_release_before_pipe :
  assert property (frag_arb_release_valid |-> !(take_queued || take_direct))
  else $error("%m: a pipeline result passed a parked fragment");

  arb_tracker_ready_rule :
  assert property (arb_tracker_ready == (port_free && !(tracker_arb_tag_valid && !frag_arb_wb_ready)))
  else $error("%m: tracker ready differs from a free port and write-back credit");

  arb_release_ready_rule :
  assert property (arb_frag_release_ready == (port_free && !tracker_arb_valid))
  else $error("%m: release ready differs from a free port behind the tracker");

  // WRITE-BACK
  arb_wb_with_credit :
  assert property (arb_frag_wb_valid |-> frag_arb_wb_ready)
  else $error("%m: write-back without ready");

  arb_wb_per_tagged_load :
  assert property (arb_frag_wb_valid == ((take_tracker && tracker_arb_tag_valid)
      || (take_queued && queue_tag_valid) || (take_direct && pipe_tag_valid)))
  else $error("%m: tagged result loaded without its write-back, or a stray write-back");

  arb_wb_blocked_c :
  cover property (pipe_valid && pipe_tag_valid && !frag_arb_wb_ready);
  arb_release_taken_c :
  cover property (take_release);
  arb_wb_c :
  cover property (arb_frag_wb_valid);

endmodule

bind cal_result_arb cal_result_arb_sva u_cal_result_arb_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .res_valid             (res_valid),
    .res_ready             (res_ready),
    .res_result            (res_result),
    .tracker_arb_valid     (tracker_arb_valid),
    .tracker_arb_tag_valid (tracker_arb_tag_valid),
    .arb_tracker_ready     (arb_tracker_ready),
    .frag_arb_release_valid(frag_arb_release_valid),
    .arb_frag_release_ready(arb_frag_release_ready),
    .cache_arb_valid_s10   (cache_arb_valid_s10),
    .frag_arb_valid_s10    (frag_arb_valid_s10),
    .arb_cache_full        (arb_cache_full),
    .arb_frag_wb_valid     (arb_frag_wb_valid),
    .frag_arb_wb_ready     (frag_arb_wb_ready),
    .fifo_count            (fifo_count_q),
    .fifo_push             (fifo_push),
    .take_tracker          (take_tracker),
    .take_release          (take_release),
    .take_queued           (take_queued),
    .take_direct           (take_direct),
    .queue_tag_valid       (queue_head.tag_valid),
    .pipe_tag_valid        (pipe_entry.tag_valid)
);
