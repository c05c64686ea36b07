// Result sink with random backpressure.
module cal_res_sink (
    input  logic clk,
    input  logic rst_n,
    input  logic res_valid,
    output logic res_ready
);

  int ready_percent;
  bit hold;

  initial begin
    res_ready = 1'b0;
    ready_percent = 100;
    hold = 1'b0;
  end

  task automatic set_ready_percent(input int percent);
    ready_percent = percent;
  endtask

  // Holds res_ready low until released.
  task automatic set_hold(input bit value);
    hold = value;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ready <= 1'b0;
    end else if (hold) begin
      res_ready <= 1'b0;
    end else begin
      res_ready <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
