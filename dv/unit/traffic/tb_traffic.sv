// Checks that both Zipf traces depend on their seed alone.
module tb_traffic;
  import cal_frame_pkg::*;
  import cal_traffic_pkg::*;

  int          checks;
  int          errors;
  bit          clk;
  bit          noise_on;
  int unsigned noise;

  // UNRELATED RANDOM ACTIVITY
  initial forever #1 clk = !clk;

  always @(posedge clk) if (noise_on) noise = $urandom;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR: %s", message);
    end
  endfunction

  // FLOW TRACE
  // With disturb set, other draws are made between the headers, in this process and in the
  // clocked one, and time passes every 64 headers.
  task automatic flow_trace_checksum(input longint unsigned seed, input int headers,
                                     input bit disturb, output longint unsigned sum,
                                     output int flows);
    cal_flow_trace trace;
    cal_frame_t    frames[int];
    trace = new(cal_flow_trace_default(), seed);
    noise_on = disturb;
    sum = 64'hCBF2_9CE4_8422_2325;
    for (int index = 0; index < headers; index++) begin
      int gap;
      int flow;
      gap  = trace.next_gap();
      flow = trace.next_flow();
      if (disturb) begin
        noise = $urandom;
        if (index % 64 == 0) @(posedge clk);
      end
      if (!frames.exists(flow)) frames[flow] = trace.frame_source.frame(30, 70);
      sum = trace_checksum(sum, gap, flow, frames[flow]);
      if (trace.ended >= 0) frames.delete(trace.ended);
    end
    noise_on = 1'b0;
    flows = trace.distinct_flows();
  endtask

  // FIXED POPULATION
  task automatic traffic_checksum(input longint unsigned seed, input int headers, input bit disturb,
                                  output longint unsigned sum);
    cal_traffic traffic;
    cal_frame_t frames[int];
    traffic = new(cal_traffic_default(), seed);
    noise_on = disturb;
    sum = 64'hCBF2_9CE4_8422_2325;
    for (int index = 0; index < headers; index++) begin
      int gap;
      int flow;
      gap  = traffic.next_gap();
      flow = traffic.next_flow();
      if (disturb) begin
        noise = $urandom;
        if (index % 64 == 0) @(posedge clk);
      end
      if (!frames.exists(flow)) frames[flow] = traffic.frame_source.frame(30, 70);
      sum = trace_checksum(sum, gap, flow, frames[flow]);
    end
    noise_on = 1'b0;
  endtask

  initial begin
    longint unsigned seed;
    int              headers;
    longint unsigned quiet;
    longint unsigned disturbed;
    longint unsigned other_seed;
    int              quiet_flows;
    int              disturbed_flows;
    int              other_flows;
    checks   = 0;
    errors   = 0;
    noise_on = 1'b0;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    if (!$value$plusargs("headers=%d", headers)) headers = 20000;

    flow_trace_checksum(seed, headers, 1'b0, quiet, quiet_flows);
    flow_trace_checksum(seed, headers, 1'b1, disturbed, disturbed_flows);
    flow_trace_checksum(seed + 1, headers, 1'b0, other_seed, other_flows);
    $display("MEASURE flow_trace_checksum %016h", quiet);
    $display("MEASURE flow_trace_distinct_flows %0d", quiet_flows);
    check(disturbed == quiet && disturbed_flows == quiet_flows, $sformatf(
          "flow trace %016h with other draws, %016h without", disturbed, quiet));
    check(other_seed != quiet, "flow trace does not change with the seed");

    traffic_checksum(seed, headers, 1'b0, quiet);
    traffic_checksum(seed, headers, 1'b1, disturbed);
    traffic_checksum(seed + 1, headers, 1'b0, other_seed);
    $display("MEASURE traffic_checksum %016h", quiet);
    check(disturbed == quiet, $sformatf(
          "fixed-population trace %016h with other draws, %016h without", disturbed, quiet));
    check(other_seed != quiet, "fixed-population trace does not change with the seed");

    if (errors == 0 && checks > 0) $display("RESULT PASS checks=%0d", checks);
    else $display("RESULT FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
