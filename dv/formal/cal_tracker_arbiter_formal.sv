// Formal harness of the round-robin arbiter, bound into cal_tracker_arbiter.
module cal_tracker_arbiter_formal #(
    parameter  int unsigned WIDTH       = 32,
    localparam int unsigned INDEX_WIDTH = $clog2(WIDTH)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      WIDTH-1:0] request,
    input logic                   accept,
    input logic                   grant_valid,
    input logic [      WIDTH-1:0] grant,
    input logic [INDEX_WIDTH-1:0] grant_index
);

  logic [INDEX_WIDTH-1:0] watch;  // undriven, an arbitrary constant in the proof
  logic                 started_q = 1'b0;
  logic                 watch_pending_q;
  logic [INDEX_WIDTH:0] passed_q;  // grants to others while the watched request waits

  // RESET
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ENVIRONMENT
  // A request is held until it is granted and accepted.
  always_ff @(posedge clk) begin
    if (started_q) begin
      watch_pending_q <= request[watch] && !(accept && grant[watch]);
    end else begin
      watch_pending_q <= 1'b0;
    end
  end

  always_comb begin
    if (watch_pending_q) begin
      assume (request[watch]);
    end
  end

  // WAIT COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (!request[watch] || (accept && grant[watch])) begin
      passed_q <= '0;
    end else if (accept && grant_valid) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~request) == '0);
      assert (grant_valid == (request != '0));
      assert (!grant_valid || (grant == (WIDTH'(1) << grant_index)));
      assert (passed_q < (INDEX_WIDTH + 1)'(WIDTH));
    end
  end

  // Reached with every other requester granted once
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (passed_q == (INDEX_WIDTH + 1)'(WIDTH - 1));
    end
  end

endmodule

bind cal_tracker_arbiter cal_tracker_arbiter_formal #(
    .WIDTH(WIDTH)
) u_cal_tracker_arbiter_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .accept     (accept),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_index(grant_index)
);
