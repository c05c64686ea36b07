// Reset from unknown state on the gate-level netlist, with control outputs checked for X.
`timescale 1ps / 1ps
module tb_gls_reset;
  import cal_pkg::*;

  localparam int unsigned ClockHalf = 1302;  // 384 MHz
  localparam int unsigned FirstAccessWaitsMax = 8;
  localparam int unsigned AccessWaitsMax = 1;
  localparam int unsigned InitCyclesMax = 4096;
  localparam logic [31:0] IdValue = 32'hCA1F_0100;
  localparam logic [31:0] VxlanPortValue = 32'd4789;
  localparam logic [31:0] FragTimeoutValue = 32'd1000;

  // DUT PORTS
  logic                       clk;
  logic                       rst_n;
  logic                       hdr_valid;
  logic                       hdr_ready;
  logic [      HDR_WIDTH-1:0] hdr_data;
  logic [   HANDLE_WIDTH-1:0] hdr_handle;
  logic [FRAME_LEN_WIDTH-1:0] hdr_frame_len;
  logic [     PORT_WIDTH-1:0] hdr_port;
  logic                       hdr_mac_error;
  logic                       res_valid;
  logic                       res_ready;
  logic [   HANDLE_WIDTH-1:0] res_handle;
  logic [   ACTION_WIDTH-1:0] res_action;
  logic [    QUEUE_WIDTH-1:0] res_rss_queue;
  logic [      EXC_WIDTH-1:0] res_exception;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [ APB_ADDR_WIDTH-1:0] paddr;
  logic [ APB_DATA_WIDTH-1:0] pwdata;
  logic [                3:0] pstrb;
  logic [                2:0] pprot;
  logic                       pready;
  logic [ APB_DATA_WIDTH-1:0] prdata;
  logic                       pslverr;

  cal_fce u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_valid    (hdr_valid),
      .hdr_ready    (hdr_ready),
      .hdr_data     (hdr_data),
      .hdr_handle   (hdr_handle),
      .hdr_frame_len(hdr_frame_len),
      .hdr_port     (hdr_port),
      .hdr_mac_error(hdr_mac_error),
      .res_valid    (res_valid),
      .res_ready    (res_ready),
      .res_handle   (res_handle),
      .res_action   (res_action),
      .res_rss_queue(res_rss_queue),
      .res_exception(res_exception),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  // CHECKS
  int checks;
  int errors;
  int cycle;
  bit in_reset;
  bit after_reset;

  function automatic int unknown_bits(input logic [63:0] value);
    int count = 0;
    for (int index = 0; index < 64; index++) begin
      if ($isunknown(value[index])) count++;
    end
    return count;
  endfunction

  task automatic fail(input string message);
    $display("ERROR: [%0d] %s", cycle, message);
    errors++;
  endtask

  // Outputs are sampled just before each rising edge, so a value counts once it has settled.
  always @(posedge clk) begin
    cycle++;
    if (in_reset && cycle > 1) begin
      checks++;
      if ({hdr_ready, res_valid, pready} !== 3'b000) begin
        fail($sformatf("in reset: hdr_ready %b res_valid %b pready %b", hdr_ready, res_valid, pready
             ));
      end
    end
    if (after_reset) begin
      checks++;
      if ($isunknown({hdr_ready, res_valid, pready, pslverr})) begin
        fail($sformatf(
             "unknown control output: hdr_ready %b res_valid %b pready %b pslverr %b",
             hdr_ready,
             res_valid,
             pready,
             pslverr
             ));
      end
    end
  end

  // APB MASTER
  // The bus is driven on the falling edge and the completion is taken on the rising edge.
  task automatic apb_read(input logic [APB_ADDR_WIDTH-1:0] addr, input int waits_max,
                          output logic [31:0] data, output logic error);
    int waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > 64) break;
    end
    data  = prdata;
    error = pslverr;
    checks++;
    if (waits > waits_max) fail($sformatf("read 0x%03h took %0d wait cycles", addr, waits));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_read(input logic [APB_ADDR_WIDTH-1:0] addr, input int waits_max,
                            input logic [31:0] expected, input logic [31:0] mask);
    logic [31:0] data;
    logic        error;
    apb_read(addr, waits_max, data, error);
    checks++;
    if (error !== 1'b0 || ((data ^ expected) & mask) !== 32'd0) begin
      fail($sformatf(
           "read 0x%03h: observed 0x%08h pslverr %b, expected 0x%08h mask 0x%08h",
           addr,
           data,
           error,
           expected,
           mask
           ));
    end
  endtask

  // SEQUENCE
  // Every flop and memory starts unknown. The reset falls from X at time zero, and the first
  // access is on the bus in the cycle the reset rises, so it waits out the synchronizer.
  int idle_cycles;
  int reset_cycles;

  initial begin
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = InitCyclesMax + 200;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 2;
    checks = 0;
    errors = 0;
    cycle = 0;
    in_reset = 1'b0;
    after_reset = 1'b0;
    hdr_valid = 1'b0;
    hdr_data = '0;
    hdr_handle = '0;
    hdr_frame_len = '0;
    hdr_port = '0;
    hdr_mac_error = 1'b0;
    res_ready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    after_reset = 1'b1;

    // First access after reset
    check_read(REG_ID, FirstAccessWaitsMax, IdValue, '1);

    // Idle until the init sweep has ended
    repeat (idle_cycles) @(posedge clk);
    @(negedge clk);

    // Registers with known values
    check_read(REG_ID, AccessWaitsMax, IdValue, '1);
    check_read(REG_CTRL, AccessWaitsMax, 32'd0, '1);
    check_read(REG_STATUS, AccessWaitsMax, 32'd1, 32'd1);
    check_read(REG_VXLAN_PORT, AccessWaitsMax, VxlanPortValue, 32'h0000_FFFF);
    check_read(REG_FRAG_TIMEOUT, AccessWaitsMax, FragTimeoutValue, 32'h0000_FFFF);
    check_read(REG_ID, AccessWaitsMax, IdValue, '1);
    repeat (16) @(posedge clk);

    // Data outputs are not reset, so unknown bits here show that the run started from X.
    $display("unknown data output bits after the reads: res %0d of 39, prdata %0d of 32",
             unknown_bits({res_handle, res_action, res_rss_queue, res_exception}), unknown_bits(
             prdata));

    if (errors == 0 && checks > 0) begin
      $display("RESULT PASS checks=%0d", checks);
    end else begin
      $display("RESULT FAIL errors=%0d checks=%0d", errors, checks);
    end
    $finish;
  end

endmodule
