// Behavioural model of a single-port fakeram macro for gate-level simulation.
module cal_gls_sram #(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  // The contents are left unwritten, so they start as X in a four-state simulator. Read data
  // is X in every cycle that does not follow a read, which the wrappers never rely on.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      $error("%m: unknown enable or address with ce_in %b we_in %b", ce_in, we_in);
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
