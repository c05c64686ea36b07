// Formal harness of the result arbiter, bound into cal_result_arb.
module cal_result_arb_formal
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          cache_arb_valid_s10,
    input cal_result_t                                   cache_arb_result_s10,
    input logic                                          cache_arb_use_act_ram_s10,
    input logic                                          cache_arb_tag_valid_s10,
    input cal_frag_tag_t                                 cache_arb_tag_s10,
    input logic             [          ACTION_WIDTH-1:0] search_arb_act_data,
    input logic                                          frag_arb_valid_s10,
    input cal_result_t                                   frag_arb_result_s10,
    input logic                                          arb_cache_full,
    input logic                                          tracker_arb_valid,
    input cal_result_t                                   tracker_arb_result,
    input logic                                          tracker_arb_tag_valid,
    input cal_frag_tag_t                                 tracker_arb_tag,
    input logic                                          arb_tracker_ready,
    input logic                                          frag_arb_release_valid,
    input cal_result_t                                   frag_arb_release_result,
    input logic                                          arb_frag_release_ready,
    input logic                                          arb_frag_wb_valid,
    input cal_frag_tag_t                                 arb_frag_wb_tag,
    input cal_frag_result_t                              arb_frag_wb_result,
    input logic                                          frag_arb_wb_ready,
    input logic                                          res_valid,
    input logic                                          res_ready,
    input cal_result_t                                   res_result,
    // internal state
    input logic             [  ARB_FIFO_COUNT_WIDTH-1:0] fifo_count,
    input logic             [$clog2(ARB_FIFO_DEPTH)-1:0] read_pointer,
    input logic             [$clog2(ARB_FIFO_DEPTH)-1:0] write_pointer,
    input cal_arb_entry_t   [        ARB_FIFO_DEPTH-1:0] fifo,
    input logic                                          port_load,
    input cal_result_t                                   port_next
);

  localparam int unsigned PointerWidth = $clog2(ARB_FIFO_DEPTH);

  logic [HANDLE_WIDTH-1:0] watch;  // undriven, an arbitrary constant in the proof
  logic started_q = 1'b0;
  logic full_late_q;
  logic tracker_wait_q;
  logic release_wait_q;
  cal_result_t tracker_result_q;
  logic tracker_tag_valid_q;
  cal_frag_tag_t tracker_tag_q;
  cal_result_t release_result_q;
  logic pipe_valid;
  cal_arb_entry_t pipe_entry;  // reference of the entry that the pipeline offers
  cal_arb_entry_t tracker_entry;
  cal_arb_entry_t release_entry;
  logic pipe_enter;
  logic tracker_enter;
  logic release_enter;
  logic watch_enter;
  logic watch_leave;
  logic watch_load;
  cal_arb_entry_t watch_entry;
  logic watch_in_q;  // the watched handle is inside the arbiter
  logic watch_wb_due_q;  // the watched result is tagged and not yet written back
  cal_arb_entry_t watch_entry_q;
  cal_arb_entry_t watch_now;
  logic [2:0] watch_copies;
  logic watch_fifo_match;

  // RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // REFERENCE ENTRIES
  assign pipe_valid = cache_arb_valid_s10 || frag_arb_valid_s10;

  always_comb begin
    pipe_entry = '0;
    if (frag_arb_valid_s10) begin
      pipe_entry.result = frag_arb_result_s10;
    end else begin
      pipe_entry.counted = 1'b1;
      pipe_entry.tag_valid = cache_arb_tag_valid_s10;
      pipe_entry.tag = cache_arb_tag_s10;
      pipe_entry.result = cache_arb_result_s10;
      if (cache_arb_use_act_ram_s10) begin
        pipe_entry.result.action = search_arb_act_data;
      end
    end

    tracker_entry = '0;
    tracker_entry.tag_valid = tracker_arb_tag_valid;
    tracker_entry.tag = tracker_arb_tag;
    tracker_entry.result = tracker_arb_result;

    release_entry = '0;
    release_entry.result = frag_arb_release_result;
  end

  // ENVIRONMENT
  // The flow cache and the fragment table decide at D and stop in the cycle after the full
  // flag, a released miss or parked fragment holds until taken, and a handle is never in the
  // arbiter twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_late_q    <= 1'b0;
      tracker_wait_q <= 1'b0;
      release_wait_q <= 1'b0;
    end else begin
      full_late_q    <= arb_cache_full;
      tracker_wait_q <= tracker_arb_valid && !arb_tracker_ready;
      release_wait_q <= frag_arb_release_valid && !arb_frag_release_ready;
    end
  end

  always_ff @(posedge clk) begin
    tracker_result_q    <= tracker_arb_result;
    tracker_tag_valid_q <= tracker_arb_tag_valid;
    tracker_tag_q       <= tracker_arb_tag;
    release_result_q    <= frag_arb_release_result;
  end

  assign pipe_enter = pipe_valid && (pipe_entry.result.handle == watch);
  assign tracker_enter = tracker_arb_valid && arb_tracker_ready
      && (tracker_arb_result.handle == watch);
  assign release_enter = frag_arb_release_valid && arb_frag_release_ready
      && (frag_arb_release_result.handle == watch);
  assign watch_enter = pipe_enter || tracker_enter || release_enter;
  assign watch_leave = res_valid && res_ready && (res_result.handle == watch);

  always_comb begin
    if (rst_n) begin
      assume (!(full_late_q && pipe_valid));
      assume (!(cache_arb_valid_s10 && frag_arb_valid_s10));
      assume (!tracker_wait_q || (tracker_arb_valid && (tracker_arb_result == tracker_result_q)
          && (tracker_arb_tag_valid == tracker_tag_valid_q) && (tracker_arb_tag == tracker_tag_q)));
      assume (!release_wait_q || (frag_arb_release_valid
          && (frag_arb_release_result == release_result_q)));
      assume (!(watch_in_q && watch_enter));
      assume (!(pipe_valid && tracker_arb_valid
          && (pipe_entry.result.handle == tracker_arb_result.handle)));
      assume (!(pipe_valid && frag_arb_release_valid
          && (pipe_entry.result.handle == frag_arb_release_result.handle)));
      assume (!(tracker_arb_valid && frag_arb_release_valid
          && (tracker_arb_result.handle == frag_arb_release_result.handle)));
    end
  end

  // WATCHED HANDLE
  always_comb begin
    watch_entry = pipe_entry;
    if (tracker_enter) begin
      watch_entry = tracker_entry;
    end else if (release_enter) begin
      watch_entry = release_entry;
    end
  end

  assign watch_now  = watch_enter ? watch_entry : watch_entry_q;
  assign watch_load = port_load && (port_next.handle == watch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_in_q     <= 1'b0;
      watch_wb_due_q <= 1'b0;
    end else begin
      if (watch_enter || watch_leave) begin
        watch_in_q <= watch_enter;
      end
      if (watch_load) begin
        watch_wb_due_q <= 1'b0;
      end else if (watch_enter) begin
        watch_wb_due_q <= watch_entry.tag_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_enter) begin
      watch_entry_q <= watch_entry;
    end
  end

  always_comb begin
    watch_copies = 3'(res_valid && (res_result.handle == watch));
    watch_fifo_match = 1'b1;
    for (int unsigned position = 0; position < ARB_FIFO_DEPTH; position++) begin
      if ((ARB_FIFO_COUNT_WIDTH'(position) < fifo_count)
          && (fifo[read_pointer+PointerWidth'(position)].result.handle == watch)) begin
        watch_copies = watch_copies + 3'd1;
        if ((fifo[read_pointer+PointerWidth'(position)].result != watch_entry_q.result)
            || (fifo[read_pointer+PointerWidth'(position)].tag_valid != watch_entry_q.tag_valid)
            || (watch_entry_q.tag_valid
            && (fifo[read_pointer+PointerWidth'(position)].tag != watch_entry_q.tag))) begin
          watch_fifo_match = 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  // Every result that entered is held exactly once, unchanged, until the port transfers it.
  always_comb begin
    if (rst_n) begin
      assert (fifo_count <= ARB_FIFO_COUNT_WIDTH'(ARB_FIFO_DEPTH));
      assert (write_pointer - read_pointer == PointerWidth'(fifo_count));
      assert (watch_copies == 3'(watch_in_q));
      assert (!watch_leave || watch_in_q);
      assert (!(res_valid && (res_result.handle == watch)) || (res_result == watch_entry_q.result));
      assert (watch_fifo_match);
    end
  end

  // A tagged result is written back exactly once, as it enters the port register, with its own
  // tag and result, and only while the fragment table can take it.
  always_comb begin
    if (rst_n) begin
      assert (!arb_frag_wb_valid || (port_load && frag_arb_wb_ready));
      assert (!watch_load || (arb_frag_wb_valid == watch_now.tag_valid));
      assert (!(watch_load && watch_now.tag_valid) || (arb_frag_wb_tag == watch_now.tag));
      assert (!watch_load || ((arb_frag_wb_result.action == watch_now.result.action)
          && (arb_frag_wb_result.queue == watch_now.result.queue)
          && (arb_frag_wb_result.exception == watch_now.result.exception)));
      assert (watch_wb_due_q == (watch_in_q && watch_entry_q.tag_valid
          && !(res_valid && (res_result.handle == watch))));
      assert (!(watch_in_q && watch_entry_q.tag_valid && !watch_wb_due_q) || !watch_load);
    end
  end

endmodule

bind cal_result_arb cal_result_arb_formal u_cal_result_arb_formal (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .cache_arb_valid_s10      (cache_arb_valid_s10),
    .cache_arb_result_s10     (cache_arb_result_s10),
    .cache_arb_use_act_ram_s10(cache_arb_use_act_ram_s10),
    .cache_arb_tag_valid_s10  (cache_arb_tag_valid_s10),
    .cache_arb_tag_s10        (cache_arb_tag_s10),
    .search_arb_act_data      (search_arb_act_data),
    .frag_arb_valid_s10       (frag_arb_valid_s10),
    .frag_arb_result_s10      (frag_arb_result_s10),
    .arb_cache_full           (arb_cache_full),
    .tracker_arb_valid        (tracker_arb_valid),
    .tracker_arb_result       (tracker_arb_result),
    .tracker_arb_tag_valid    (tracker_arb_tag_valid),
    .tracker_arb_tag          (tracker_arb_tag),
    .arb_tracker_ready        (arb_tracker_ready),
    .frag_arb_release_valid   (frag_arb_release_valid),
    .frag_arb_release_result  (frag_arb_release_result),
    .arb_frag_release_ready   (arb_frag_release_ready),
    .arb_frag_wb_valid        (arb_frag_wb_valid),
    .arb_frag_wb_tag          (arb_frag_wb_tag),
    .arb_frag_wb_result       (arb_frag_wb_result),
    .frag_arb_wb_ready        (frag_arb_wb_ready),
    .res_valid                (res_valid),
    .res_ready                (res_ready),
    .res_result               (res_result),
    .fifo_count               (fifo_count_q),
    .read_pointer             (read_pointer_q),
    .write_pointer            (write_pointer_q),
    .fifo                     (fifo_q),
    .port_load                (port_load),
    .port_next                (port_next)
);
