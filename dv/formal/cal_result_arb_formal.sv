// Formal harness of the result arbiter, bound into cal_result_arb.
module cal_result_arb_formal
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    cache_arb_valid_s10,
    input cal_result_t                                             cache_arb_result_s10,
    input logic                                                    arb_cache_full,
    input logic                                                    tracker_arb_valid,
    input cal_result_t                                             tracker_arb_result,
    input logic                                                    arb_tracker_ready,
    input logic                                                    res_valid,
    input logic                                                    res_ready,
    input cal_result_t                                             res_result,
    // internal state
    input logic        [ARB_FIFO_COUNT_WIDTH-1:0]                  fifo_count,
    input logic        [     $clog2(ARB_FIFO_DEPTH)-1:0]           read_pointer,
    input logic        [     $clog2(ARB_FIFO_DEPTH)-1:0]           write_pointer,
    input cal_result_t [           ARB_FIFO_DEPTH-1:0]             fifo
);

  localparam int unsigned PointerWidth = $clog2(ARB_FIFO_DEPTH);

  logic [HANDLE_WIDTH-1:0] watch;  // undriven, an arbitrary constant in the proof
  logic started_q = 1'b0;
  logic full_late_q;
  logic tracker_wait_q;
  cal_result_t tracker_result_q;
  logic watch_in_q;  // the watched handle is inside the arbiter
  logic watch_enter;
  logic watch_leave;
  logic [2:0] watch_copies;

  // RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ENVIRONMENT
  // The flow cache stops in the cycle after the full flag, a released result holds until taken,
  // and a handle is never in the arbiter twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_late_q    <= 1'b0;
      tracker_wait_q <= 1'b0;
    end else begin
      full_late_q    <= arb_cache_full;
      tracker_wait_q <= tracker_arb_valid && !arb_tracker_ready;
    end
  end

  always_ff @(posedge clk) begin
    tracker_result_q <= tracker_arb_result;
  end

  assign watch_enter = (cache_arb_valid_s10 && (cache_arb_result_s10.handle == watch))
      || (tracker_arb_valid && arb_tracker_ready && (tracker_arb_result.handle == watch));
  assign watch_leave = res_valid && res_ready && (res_result.handle == watch);

  always_comb begin
    if (rst_n) begin
      assume (!(full_late_q && cache_arb_valid_s10));
      assume (!tracker_wait_q || (tracker_arb_valid && (tracker_arb_result == tracker_result_q)));
      assume (!(watch_in_q && watch_enter));
      assume (!(cache_arb_valid_s10 && tracker_arb_valid
          && (cache_arb_result_s10.handle == tracker_arb_result.handle)));
    end
  end

  // WATCHED HANDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_in_q <= 1'b0;
    end else if (watch_enter || watch_leave) begin
      watch_in_q <= watch_enter;
    end
  end

  always_comb begin
    watch_copies = 3'(res_valid && (res_result.handle == watch));
    for (int unsigned position = 0; position < ARB_FIFO_DEPTH; position++) begin
      if ((ARB_FIFO_COUNT_WIDTH'(position) < fifo_count)
          && (fifo[read_pointer+PointerWidth'(position)].handle == watch)) begin
        watch_copies = watch_copies + 3'd1;
      end
    end
  end

  // PROPERTIES
  // Every result that entered is held exactly once until the port transfers it.
  always_comb begin
    if (rst_n) begin
      assert (fifo_count <= ARB_FIFO_COUNT_WIDTH'(ARB_FIFO_DEPTH));
      assert (write_pointer - read_pointer == PointerWidth'(fifo_count));
      assert (watch_copies == 3'(watch_in_q));
      assert (!watch_leave || watch_in_q);
    end
  end

endmodule

bind cal_result_arb cal_result_arb_formal u_cal_result_arb_formal (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cache_arb_valid_s10 (cache_arb_valid_s10),
    .cache_arb_result_s10(cache_arb_result_s10),
    .arb_cache_full      (arb_cache_full),
    .tracker_arb_valid   (tracker_arb_valid),
    .tracker_arb_result  (tracker_arb_result),
    .arb_tracker_ready   (arb_tracker_ready),
    .res_valid           (res_valid),
    .res_ready           (res_ready),
    .res_result          (res_result),
    .fifo_count          (fifo_count_q),
    .read_pointer        (read_pointer_q),
    .write_pointer       (write_pointer_q),
    .fifo                (fifo_q)
);
