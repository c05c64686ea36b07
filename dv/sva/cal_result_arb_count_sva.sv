// Bound checks that every result entering the arbiter leaves the port exactly once.
module cal_result_arb_count_sva
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     cache_arb_valid_s10,
    input cal_result_t                              cache_arb_result_s10,
    input logic                                     frag_arb_valid_s10,
    input cal_result_t                              frag_arb_result_s10,
    input logic                                     arb_cache_full,
    input logic                                     tracker_arb_valid,
    input cal_result_t                              tracker_arb_result,
    input logic                                     arb_tracker_ready,
    input logic                                     frag_arb_release_valid,
    input cal_result_t                              frag_arb_release_result,
    input logic                                     arb_frag_release_ready,
    input logic                                     res_valid,
    input logic                                     res_ready,
    input cal_result_t                              res_result,
    input logic        [  ARB_FIFO_COUNT_WIDTH-1:0] fifo_count,
    input logic        [$clog2(ARB_FIFO_DEPTH)-1:0] read_pointer,
    input logic        [$clog2(ARB_FIFO_DEPTH)-1:0] write_pointer
);

  localparam int unsigned PointerWidth = $clog2(ARB_FIFO_DEPTH);
  localparam int unsigned Handles = 1 << HANDLE_WIDTH;

  logic [Handles-1:0] inside_q;  // handles between the arbiter inputs and the port
  logic [31:0] held_q;
  logic full_late_q;
  logic pipe_enter;
  logic [HANDLE_WIDTH-1:0] pipe_handle;
  logic tracker_enter;
  logic release_enter;
  logic leave;

  // The fragment table result replaces the cache result in the same pipeline slot.
  assign pipe_enter = cache_arb_valid_s10 || frag_arb_valid_s10;
  assign pipe_handle = frag_arb_valid_s10 ? frag_arb_result_s10.handle
      : cache_arb_result_s10.handle;
  assign tracker_enter = tracker_arb_valid && arb_tracker_ready;
  assign release_enter = frag_arb_release_valid && arb_frag_release_ready;
  assign leave = res_valid && res_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q    <= '0;
      held_q      <= '0;
      full_late_q <= 1'b0;
    end else begin
      if (leave) begin
        inside_q[res_result.handle] <= 1'b0;
      end
      if (pipe_enter) begin
        inside_q[pipe_handle] <= 1'b1;
      end
      if (tracker_enter) begin
        inside_q[tracker_arb_result.handle] <= 1'b1;
      end
      if (release_enter) begin
        inside_q[frag_arb_release_result.handle] <= 1'b1;
      end
      held_q <= held_q + 32'(pipe_enter) + 32'(tracker_enter) + 32'(release_enter) - 32'(leave);
      full_late_q <= arb_cache_full;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SOURCES
  count_pipe_one_source :
  assert property (!(cache_arb_valid_s10 && frag_arb_valid_s10))
  else $error("%m: cache and fragment table results in one S10 slot");

  count_pipe_stops_when_full :
  assert property (full_late_q |-> !pipe_enter)
  else $error("%m: pipeline result for handle %0h after the full flag", pipe_handle);

  count_one_direct_source :
  assert property (!(tracker_enter && release_enter))
  else $error("%m: released miss and parked fragment taken together");

  // HANDLES
  count_pipe_handle_new :
  assert property (pipe_enter |-> !inside_q[pipe_handle])
  else $error("%m: handle %0h entered twice", pipe_handle);

  count_tracker_handle_new :
  assert property (tracker_enter |-> !inside_q[tracker_arb_result.handle]
      && !(pipe_enter && (pipe_handle == tracker_arb_result.handle)))
  else $error("%m: handle %0h entered twice", tracker_arb_result.handle);

  count_release_handle_new :
  assert property (release_enter |-> !inside_q[frag_arb_release_result.handle]
      && !(pipe_enter && (pipe_handle == frag_arb_release_result.handle)))
  else $error("%m: parked fragment handle %0h entered twice", frag_arb_release_result.handle);

  count_leave_entered :
  assert property (leave |-> inside_q[res_result.handle])
  else $error("%m: result for handle %0h that did not enter", res_result.handle);

  // OCCUPANCY
  count_nothing_lost :
  assert property (held_q == 32'(fifo_count) + 32'(res_valid))
  else $error("%m: %0d results entered but %0d are held", held_q, fifo_count + res_valid);

  count_pointers :
  assert property (write_pointer - read_pointer == PointerWidth'(fifo_count))
  else $error("%m: FIFO pointers disagree with its count");

endmodule

bind cal_result_arb cal_result_arb_count_sva u_cal_result_arb_count_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cache_arb_valid_s10    (cache_arb_valid_s10),
    .cache_arb_result_s10   (cache_arb_result_s10),
    .frag_arb_valid_s10     (frag_arb_valid_s10),
    .frag_arb_result_s10    (frag_arb_result_s10),
    .arb_cache_full         (arb_cache_full),
    .tracker_arb_valid      (tracker_arb_valid),
    .tracker_arb_result     (tracker_arb_result),
    .arb_tracker_ready      (arb_tracker_ready),
    .frag_arb_release_valid (frag_arb_release_valid),
    .frag_arb_release_result(frag_arb_release_result),
    .arb_frag_release_ready (arb_frag_release_ready),
    .res_valid              (res_valid),
    .res_ready              (res_ready),
    .res_result             (res_result),
    .fifo_count             (fifo_count_q),
    .read_pointer           (read_pointer_q),
    .write_pointer          (write_pointer_q)
);
