// Bound checks of the round-robin arbiter: one grant among the requests, granted in turn.
module cal_tracker_arbiter_sva #(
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

  logic [WIDTH-1:0][INDEX_WIDTH:0] passed_q;  // grants to others while each request waits

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int unsigned position = 0; position < WIDTH; position++) begin
        if (!request[position] || (accept && grant[position])) begin
          passed_q[position] <= '0;
        end else if (accept && grant_valid) begin
          passed_q[position] <= passed_q[position] + 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  arbiter_grant_onehot :
  assert property ($onehot0(grant))
  else $error("%m: more than one grant");

  arbiter_grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("%m: grant without a request");

  arbiter_valid_with_request :
  assert property (grant_valid == (request != '0))
  else $error("%m: grant valid differs from any request");

  arbiter_index_matches :
  assert property (grant_valid |-> (grant == (WIDTH'(1) << grant_index)))
  else $error("%m: grant index differs from the grant");

  for (genvar position = 0; position < WIDTH; position++) begin : g_fair
    arbiter_granted_in_turn :
    assert property (passed_q[position] < (INDEX_WIDTH + 1)'(WIDTH))
    else $error("%m: request %0d passed over by %0d grants", position, passed_q[position]);
  end

endmodule

bind cal_tracker_arbiter cal_tracker_arbiter_sva #(
    .WIDTH(WIDTH)
) u_cal_tracker_arbiter_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .accept     (accept),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_index(grant_index)
);
