// Result port register, fed by released results, parked fragments and queued pipeline results.
module cal_result_arb
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // pipeline results
    input logic cache_arb_valid_s10,
    input cal_result_t cache_arb_result_s10,
    input logic cache_arb_use_act_ram_s10,
    input logic cache_arb_tag_valid_s10,
    input cal_frag_tag_t cache_arb_tag_s10,
    input logic [ACTION_WIDTH-1:0] search_arb_act_data,
    input logic frag_arb_valid_s10,
    input cal_result_t frag_arb_result_s10,
    output logic arb_cache_full,
    // released misses
    input logic tracker_arb_valid,
    input cal_result_t tracker_arb_result,
    input logic tracker_arb_tag_valid,
    input cal_frag_tag_t tracker_arb_tag,
    output logic arb_tracker_ready,
    output logic [PIPE_SEQ_WIDTH-1:0] arb_tracker_pipe_done,  // pipeline results in the port so far
    // parked fragments
    input logic frag_arb_release_valid,
    input cal_result_t frag_arb_release_result,
    output logic arb_frag_release_ready,
    // first fragment write-back
    output logic arb_frag_wb_valid,
    output cal_frag_tag_t arb_frag_wb_tag,
    output cal_frag_result_t arb_frag_wb_result,
    input logic frag_arb_wb_ready,
    // result port
    output logic res_valid,
    input logic res_ready,
    output cal_result_t res_result,
    output logic arb_empty,
    output logic arb_event_result,
    output logic arb_event_exception
);

  localparam int unsigned PointerWidth = $clog2(ARB_FIFO_DEPTH);

  cal_arb_entry_t                            pipe_entry;
  logic                                      pipe_valid;
  cal_arb_entry_t                            queue_head;
  logic                                      port_free;
  logic                                      tracker_wait;
  logic                                      queued_wait;
  logic                                      direct_wait;
  logic                                      take_tracker;
  logic                                      take_release;
  logic                                      take_queued;
  logic                                      take_direct;
  logic                                      fifo_push;
  logic                                      fifo_pop;
  logic           [ARB_FIFO_COUNT_WIDTH-1:0] fifo_count_q;
  logic           [ARB_FIFO_COUNT_WIDTH-1:0] fifo_count_next;
  logic           [        PointerWidth-1:0] read_pointer_q;
  logic           [        PointerWidth-1:0] write_pointer_q;
  cal_arb_entry_t [      ARB_FIFO_DEPTH-1:0] fifo_q;
  logic                                      port_load;
  cal_result_t                               port_next;

  // PIPELINE RESULT
  // The cache and the fragment table decide the same header at D, so at most one of them has
  // an S10 result. The action RAM and the fragment result RAM data are valid only in S10.
  assign pipe_valid = cache_arb_valid_s10 || frag_arb_valid_s10;

  always_comb begin
    pipe_entry.counted   = cache_arb_valid_s10;
    pipe_entry.tag_valid = cache_arb_valid_s10 && cache_arb_tag_valid_s10;
    pipe_entry.tag       = cache_arb_tag_s10;
    pipe_entry.result    = cache_arb_result_s10;
    if (cache_arb_use_act_ram_s10) begin
      pipe_entry.result.action = search_arb_act_data;
    end
    if (frag_arb_valid_s10) begin
      pipe_entry.result = frag_arb_result_s10;
    end
  end

  assign queue_head = fifo_q[read_pointer_q];

  // PORT SELECTION
  // Released misses first, then parked fragments, then pipeline results in order. A result
  // that carries a write-back tag waits while the fragment table's write-back ready is low,
  // and nothing behind it passes, because released misses must stay ahead of the pipeline.
  assign port_free = !res_valid || res_ready;

  assign tracker_wait = tracker_arb_tag_valid && !frag_arb_wb_ready;
  assign queued_wait = queue_head.tag_valid && !frag_arb_wb_ready;
  assign direct_wait = pipe_entry.tag_valid && !frag_arb_wb_ready;

  assign arb_tracker_ready = port_free && !tracker_wait;
  assign arb_frag_release_ready = port_free && !tracker_arb_valid;

  assign take_tracker = tracker_arb_valid && arb_tracker_ready;
  assign take_release = frag_arb_release_valid && arb_frag_release_ready;
  assign take_queued = port_free && !tracker_arb_valid && !frag_arb_release_valid
      && (fifo_count_q != '0) && !queued_wait;
  assign take_direct = port_free && !tracker_arb_valid && !frag_arb_release_valid
      && (fifo_count_q == '0) && pipe_valid && !direct_wait;

  assign fifo_push = pipe_valid && !take_direct;
  assign fifo_pop = take_queued;
  assign fifo_count_next = fifo_count_q + ARB_FIFO_COUNT_WIDTH'(fifo_push)
      - ARB_FIFO_COUNT_WIDTH'(fifo_pop);

  // PIPELINE RESULT FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q    <= '0;
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
    end else begin
      if (fifo_push || fifo_pop) begin
        fifo_count_q <= fifo_count_next;
      end
      if (fifo_pop) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (fifo_push) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[write_pointer_q] <= pipe_entry;
    end
  end

  // One slot stays free for the result already in S10 when the cache sees the full flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_cache_full <= 1'b0;
    end else begin
      arb_cache_full <= fifo_count_next >= ARB_FIFO_COUNT_WIDTH'(ARB_FIFO_DEPTH - 1);
    end
  end

  // Count of cache results that have reached the port register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_tracker_pipe_done <= '0;
    end else if ((take_queued && queue_head.counted) || (take_direct && cache_arb_valid_s10)) begin
      arb_tracker_pipe_done <= arb_tracker_pipe_done + 1'b1;
    end
  end

  // PORT REGISTER
  assign port_load = take_tracker || take_release || take_queued || take_direct;

  always_comb begin
    if (take_tracker) begin
      port_next = tracker_arb_result;
    end else if (take_release) begin
      port_next = frag_arb_release_result;
    end else if (take_queued) begin
      port_next = queue_head.result;
    end else begin
      port_next = pipe_entry.result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else if (port_free) begin
      res_valid <= port_load;
    end
  end

  always_ff @(posedge clk) begin
    if (port_load) begin
      res_result <= port_next;
    end
  end

  // WRITE-BACK
  // A tagged result is written back in the cycle it enters the port register, so there is at
  // most one write-back per cycle and it is never lost.
  always_comb begin
    arb_frag_wb_valid = 1'b0;
    arb_frag_wb_tag   = pipe_entry.tag;
    if (take_tracker) begin
      arb_frag_wb_valid = tracker_arb_tag_valid;
      arb_frag_wb_tag   = tracker_arb_tag;
    end else if (take_queued) begin
      arb_frag_wb_valid = queue_head.tag_valid;
      arb_frag_wb_tag   = queue_head.tag;
    end else if (take_direct) begin
      arb_frag_wb_valid = pipe_entry.tag_valid;
    end
  end

  assign arb_frag_wb_result.action    = port_next.action;
  assign arb_frag_wb_result.queue     = port_next.queue;
  assign arb_frag_wb_result.exception = port_next.exception;

  // EVENTS
  // Counted in the transfer cycle itself, so that a counter access in that cycle sees the
  // count from before the transfer, as it does for every other event.
  assign arb_event_result    = res_valid && res_ready;
  assign arb_event_exception = res_valid && res_ready && (res_result.exception != EXC_NONE);

  assign arb_empty = (fifo_count_q == '0) && !res_valid && !pipe_valid;

endmodule
