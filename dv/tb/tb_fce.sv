// Top-level testbench of the flow classification engine.
// A test file becomes a class that extends the class of the files it uses.
`define CAL_TESTS(name, base, file) \
  class name extends base; \
    `include file \
  endclass

`define CAL_RUN(tests_class, test_task) \
  begin \
    tests_class tests; \
    tests = new(); \
    tests.test_task(); \
  end

module tb_fce;
  import cal_pkg::*;
  import cal_model_pkg::*;
  import cal_frame_pkg::*;
  import cal_traffic_pkg::*;

  localparam int unsigned ClockHalf = 1302;  // 384 MHz
  localparam int unsigned NumHandles = 1 << HANDLE_WIDTH;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned MaxErrors = 20;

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

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(ClockHalf) clk = !clk;
  end

  // DESIGN AND BUS-FUNCTIONAL MODELS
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

  cal_hdr_driver u_hdr (
      .clk          (clk),
      .rst_n        (rst_n),
      .hdr_valid    (hdr_valid),
      .hdr_ready    (hdr_ready),
      .hdr_data     (hdr_data),
      .hdr_handle   (hdr_handle),
      .hdr_frame_len(hdr_frame_len),
      .hdr_port     (hdr_port),
      .hdr_mac_error(hdr_mac_error)
  );

  cal_res_sink u_res (
      .clk      (clk),
      .rst_n    (rst_n),
      .res_valid(res_valid),
      .res_ready(res_ready)
  );

  cal_apb_master u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  // SCOREBOARD STATE
  cal_model          model;
  longint            cycle;
  longint            reset_end_cycle;
  longint            last_progress_cycle;
  int                checks;
  int                errors;
  string             test_name;

  int                free_handles        [         $];
  bit                handle_open         [NumHandles];
  cal_model_expect_t handle_expect       [NumHandles];
  longint            handle_cycle        [NumHandles];
  longint            handle_sequence     [NumHandles];
  logic [ACTION_WIDTH-1:0] handle_late_actions[NumHandles][$];  // written while in flight
  longint            flow_order          [string]     [$];
  longint            sequence_number;

  longint            stall_cycles;
  longint            results_seen;
  longint            hit_latency_max;
  longint            hit_latency_count;
  longint            latency_max;
  bit                res_waiting_q;
  longint            res_first_cycle;
  int                apb_waits;
  int                apb_errors_seen;
  int                rss_busy_seen;
  bit                watchdog_fired;
  longint            update_cycles_max;
  longint            update_count;
  longint            update_point;
  longint            default_write_cycle;
  longint            exception_write_cycle;
  longint            late_actions_seen;

  // REPORTING
  function automatic void fail(input string message);
    $display("ERROR: [%0d] %s", cycle, message);
    errors++;
    if (errors >= MaxErrors) $fatal(1, "too many errors");
  endfunction

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void measure(input string name, input string value);
    $display("MEASURE %s %s", name, value);
  endfunction

  // MONITOR
  function automatic void on_accept();
    cal_model_header_t header;
    cal_model_expect_t expected;
    header.data = hdr_data;
    header.frame_len = int'(hdr_frame_len);
    header.port = hdr_port;
    header.mac_error = hdr_mac_error;
    header.handle = hdr_handle;
    if (handle_open[hdr_handle]) fail($sformatf("handle %0d accepted while open", hdr_handle));
    else checks++;
    expected = model.accept(header);
    if (expected.frag_error != "") fail(expected.frag_error);
    handle_open[hdr_handle] = 1'b1;
    handle_expect[hdr_handle] = expected;
    handle_cycle[hdr_handle] = cycle;
    handle_sequence[hdr_handle] = sequence_number;
    handle_late_actions[hdr_handle].delete();
    if (expected.exception == EXC_NONE && !expected.frag_wait)
      flow_order[expected.flow].push_back(sequence_number);
    sequence_number++;
    last_progress_cycle = cycle;
  endfunction

  function automatic void on_result();
    cal_model_expect_t expected;
    longint latency;
    string frag_message;
    if (!handle_open[res_handle]) begin
      fail($sformatf("result for handle %0d that is not open", res_handle));
      return;
    end
    expected = handle_expect[res_handle];
    latency  = res_first_cycle - handle_cycle[res_handle];
    if (!expected.frag_wait && res_action != expected.action &&
        late_action_allowed(res_handle, res_action)) begin
      expected.action = res_action;
      late_actions_seen++;
      // A first fragment hands on the action it leaves with, so its series takes the new value.
      if (expected.exception == EXC_NONE && model.frag.firsts.exists(int'(res_handle))) begin
        model.frag.write_back(int'(res_handle), '{
                              action: res_action,
                              queue: expected.queue,
                              exception: expected.exception
                              });
      end
    end
    frag_message = model.frag_result(res_handle, res_exception, res_action, res_rss_queue);
    // Messages are formatted only on a mismatch, to keep the monitor fast.
    if (expected.frag_wait) begin
      check(frag_message == "", frag_message);
    end else if (res_exception == expected.exception && res_action == expected.action &&
        res_rss_queue == expected.queue) begin
      checks++;
    end else begin
      fail($sformatf(
           {
             "handle %0d: observed exception %0d action 0x%04h queue %0d, ",
             "expected exception %0d action 0x%04h queue %0d (key %h)"
           },
           res_handle,
           res_exception,
           res_action,
           res_rss_queue,
           expected.exception,
           expected.action,
           expected.queue,
           expected.parse.key
           ));
    end
    if (expected.exception == EXC_NONE && !expected.frag_wait) begin
      if (flow_order[expected.flow].size() == 0 || flow_order[expected.flow][0] != handle_sequence[res_handle]) begin
        fail($sformatf("handle %0d left out of flow order (key %h)", res_handle, expected.parse.key
             ));
        foreach (flow_order[expected.flow][position]) begin
          if (flow_order[expected.flow][position] == handle_sequence[res_handle]) begin
            flow_order[expected.flow].delete(position);
            break;
          end
        end
      end else begin
        checks++;
        void'(flow_order[expected.flow].pop_front());
      end
      if (flow_order[expected.flow].size() == 0) flow_order.delete(expected.flow);
    end
    if (expected.hit) begin
      if (latency > hit_latency_max) hit_latency_max = latency;
      hit_latency_count++;
    end
    if (latency > latency_max) latency_max = latency;
    model.result_done(expected);
    handle_open[res_handle] = 1'b0;
    free_handles.push_back(int'(res_handle));
    results_seen++;
    last_progress_cycle = cycle;
  endfunction

  function automatic bit late_action_allowed(input logic [HANDLE_WIDTH-1:0] handle,
                                             input logic [ACTION_WIDTH-1:0] action);
    foreach (handle_late_actions[handle][position]) begin
      if (handle_late_actions[handle][position] == action) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A header in flight when DEFAULT_ACTION or EXCEPTION_ACTION is written may leave with
  // either value, so the written value joins the actions its result may carry.
  function automatic void on_action_write(input bit exception_register,
                                          input logic [ACTION_WIDTH-1:0] value);
    if (exception_register) exception_write_cycle = cycle;
    else default_write_cycle = cycle;
    for (int handle = 0; handle < NumHandles; handle++) begin
      cal_model_expect_t expected;
      if (!handle_open[handle]) continue;
      expected = handle_expect[handle];
      if (expected.frag_wait) continue;
      if (exception_register ? expected.exception != EXC_NONE :
          (expected.exception == EXC_NONE && expected.rule.no_match)) begin
        handle_late_actions[handle].push_back(value);
      end
    end
  endfunction

  function automatic void on_apb();
    logic  [31:0] value;
    logic  [31:0] mask;
    bit           error;
    string        message;
    int           allowed;
    int           required;
    allowed  = (cycle - reset_end_cycle < 8) ? 8 : (pwrite ? 0 : 1);
    required = (cycle - reset_end_cycle < 8 || pwrite) ? 0 : 1;
    if (pwrite && paddr == REG_RULE_CMD) allowed = CAL_MODEL_PREPARE_MAX;
    if (apb_waits <= allowed && apb_waits >= required) checks++;
    else fail($sformatf("APB access 0x%03h took %0d wait cycles", paddr, apb_waits));
    if (pslverr) apb_errors_seen++;
    if (pwrite) begin
      if (pslverr && (paddr >= REG_RSS_KEY0 && paddr < REG_CACHE_KEY0)) rss_busy_seen++;
      message = model.write(paddr, pwdata, pstrb, pslverr);
      check(message == "", message);
      if (paddr == REG_RULE_CMD && !pslverr) update_point = cycle;
      if ((paddr == REG_DEFAULT_ACTION || paddr == REG_EXCEPTION_ACTION) && !pslverr)
        on_action_write(paddr == REG_EXCEPTION_ACTION, pwdata[ACTION_WIDTH-1:0]);
      if (paddr == REG_CTRL && pwdata[1] && pstrb == 4'b1111) stall_cycles = 0;
    end else begin
      model.read_expect(paddr, value, mask, error);
      if (pslverr == error && ((prdata ^ value) & mask) == 0) begin
        checks++;
      end else begin
        fail($sformatf(
             {
               "read 0x%03h: observed 0x%08h pslverr %0d, ",
               "expected 0x%08h mask 0x%08h pslverr %0d"
             },
             paddr,
             prdata,
             pslverr,
             value,
             mask,
             error
             ));
      end
      model.read_done(paddr);
    end
    last_progress_cycle = cycle;
  endfunction

  // Sampled at the clock edge, before the design's registers update.
  always @(posedge clk) begin
    cycle++;
    model.now = cycle;
    if (rst_n) begin
      if (hdr_valid && !hdr_ready) stall_cycles++;
      if (res_valid && !res_waiting_q) res_first_cycle = cycle;
      if (hdr_valid && hdr_ready) on_accept();
      if (res_valid && res_ready) on_result();
      if (psel && penable) begin
        if (pready) begin
          on_apb();
          apb_waits = 0;
        end else begin
          apb_waits++;
        end
      end
      model.end_cycle(hdr_valid && !hdr_ready);
      res_waiting_q = res_valid && !res_ready;
      if (model.outstanding != 0 && cycle - last_progress_cycle > WatchdogCycles && !watchdog_fired) begin
        watchdog_fired = 1'b1;
        fork
          watchdog_report();
        join_none
      end
    end else begin
      res_waiting_q = 1'b0;
      apb_waits = 0;
      last_progress_cycle = cycle;
    end
  end

  // Reads status and counters for the log, then ends the test.
  task automatic watchdog_report();
    $display("ERROR: watchdog: no progress for %0d cycles with %0d headers open", WatchdogCycles,
             model.outstanding);
    $display("watchdog: hdr_valid %0b hdr_ready %0b res_valid %0b res_ready %0b", hdr_valid,
             hdr_ready, res_valid, res_ready);
    fork
      begin
        logic [31:0] value;
        logic [63:0] count;
        reg_read(REG_STATUS, value);
        $display("watchdog: STATUS 0x%08h", value);
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          read_counter(index, count);
          $display("watchdog: %s %0d, model %0d", cal_counter_e'(index), count,
                   model.counts[index]);
        end
      end
      wait_cycles(2000);
    join_any
    $fatal(1, "watchdog");
  endtask

  // HELPERS
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reg_write(input logic [APB_ADDR_WIDTH-1:0] addr, input logic [31:0] data,
                           output bit error);
    u_apb.write(addr, data, error);
  endtask

  task automatic reg_set(input logic [APB_ADDR_WIDTH-1:0] addr, input logic [31:0] data);
    bit error;
    u_apb.write(addr, data, error);
  endtask

  task automatic reg_read(input logic [APB_ADDR_WIDTH-1:0] addr, output logic [31:0] data);
    bit error;
    u_apb.read(addr, data, error);
  endtask

  // Starts a fresh handle pool; the base keeps handles of an earlier run apart.
  function automatic void reset_scoreboard(input int handle_base);
    free_handles.delete();
    for (int index = 0; index < NumHandles; index++) begin
      free_handles.push_back((index + handle_base) % NumHandles);
      handle_open[index] = 1'b0;
    end
    flow_order.delete();
  endfunction

  task automatic apply_reset(input int low_cycles);
    rst_n = 1'b0;
    model.reset();
    u_hdr.flush();
    wait_cycles(low_cycles);
    @(negedge clk);
    rst_n = 1'b1;
    reset_end_cycle = cycle;
  endtask

  task automatic wait_init();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 3000);
    check(status[0], "init sweep did not finish");
    model.init_may_run = 1'b0;
    measure("init_cycles", $sformatf("%0d", cycle - reset_end_cycle));
  endtask

  task automatic start_engine();
    reg_set(REG_CTRL, 32'h1);
  endtask

  // Sends one frame; the handle comes from the free pool.
  task automatic send(input cal_bytes_t bytes, input int port, input int gap,
                      input int frame_len = -1, input bit mac_error = 1'b0);
    cal_model_header_t header;
    while (free_handles.size() == 0 || u_hdr.items.size() > 8) @(posedge clk);
    header.handle = HANDLE_WIDTH'(free_handles.pop_front());
    header.data = window(bytes);
    header.frame_len = frame_len < 0 ? bytes.size() : frame_len;
    header.port = PORT_WIDTH'(port);
    header.mac_error = mac_error;
    u_hdr.push(header, gap);
  endtask

  task automatic drain(input int limit = 200000);
    int waited;
    waited = 0;
    while ((u_hdr.pending() != 0 || model.outstanding != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(model.outstanding == 0 && u_hdr.pending() == 0, $sformatf(
          "drain: %0d headers still open", model.outstanding));
  endtask

  // Waits for the engine to report empty after a drain.
  task automatic wait_empty();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
    end while (!status[4] && polls < 1000);
    check(status[4], "engine not empty after drain");
  endtask

  function automatic cal_key_t key_of(input cal_bytes_t bytes, input int port);
    cal_parse_t parse;
    parse = model.parse(window(bytes), bytes.size(), 1'b0, PORT_WIDTH'(port));
    return parse.key;
  endfunction

  // RULES

  task automatic wait_update();
    logic [31:0] status;
    logic [31:0] cycles;
    longint start;
    start = cycle;
    do begin
      reg_read(REG_RULE_STATUS, status);
    end while (status[8] && cycle - start < 20000);
    check(!status[8], "update did not commit within 20000 cycles");
    model.update_may_run = 1'b0;
    reg_read(REG_UPDATE_CYCLES, cycles);
    check(cycles <= cycle - update_point, $sformatf(
          "UPDATE_CYCLES %0d above the observed %0d", cycles, cycle - update_point));
    if (cycles > update_cycles_max) update_cycles_max = cycles;
    update_count++;
  endtask

  task automatic stage_rule(input int index, input int group, input int priority_level,
                            input int action, input cal_key_t value);
    logic [RULE_VALUE_WORDS*32-1:0] flat;
    flat = '0;
    flat[KEY_WIDTH-1:0] = value;
    for (int word = 0; word < RULE_VALUE_WORDS; word++)
      reg_set(REG_RULE_VALUE0 + 12'(4 * word), flat[32*word+:32]);
    reg_set(REG_RULE_INFO, {12'd0, 4'(group), 4'd0, 12'(index)});
    reg_set(REG_RULE_PRIORITY, 32'(priority_level & 16'hFFFF));
    reg_set(REG_RULE_ACTION, 32'(action & 16'hFFFF));
  endtask

  // Issues a command, checks its status against the model and waits for the commit.
  task automatic rule_command(input cal_cmd_e command, input bit wait_commit, output bit error);
    logic [31:0] status;
    reg_write(REG_RULE_CMD, {30'd0, command}, error);
    reg_read(REG_RULE_STATUS, status);
    check(model.check_rule_status(status) == "", model.check_rule_status(status));
    if (!error && command != CMD_MASK && wait_commit) wait_update();
  endtask

  task automatic rule_insert(input int index, input int group, input int priority_level,
                             input int action, input cal_key_t value, output bit error);
    stage_rule(index, group, priority_level, action, value);
    rule_command(CMD_INSERT, 1'b1, error);
  endtask

  task automatic rule_delete(input int index, output bit error);
    reg_set(REG_RULE_INFO, {20'd0, 12'(index)});
    rule_command(CMD_DELETE, 1'b1, error);
  endtask

  task automatic group_mask(input int group, input cal_key_t mask);
    bit error;
    stage_rule(0, group, 0, 0, mask);
    rule_command(CMD_MASK, 1'b0, error);
    check(!error, $sformatf("mask write to group %0d refused", group));
  endtask

  // Address prefixes are counted from the low end so that IPv4 keys are covered too.
  function automatic cal_key_t low_prefix_mask(input int src_bits, input int dst_bits,
                                               input bit src_port, input bit dst_port,
                                               input bit protocol, input bit meta);
    /* verilator no_inline_task */
    cal_key_t mask;
    mask = '0;
    if (src_bits > 0)
      mask.src_addr = (~128'd0 >> (128 - 32)) & ~((128'd1 << (32 - src_bits)) - 1) | (~128'd0 << 32);
    if (dst_bits > 0)
      mask.dst_addr = (~128'd0 >> (128 - 32)) & ~((128'd1 << (32 - dst_bits)) - 1) | (~128'd0 << 32);
    if (src_port) mask.src_port = '1;
    if (dst_port) mask.dst_port = '1;
    if (protocol) mask.protocol = '1;
    if (meta) mask.meta = '1;
    return mask;
  endfunction

  // Sixteen masks used by the rule tests; the first ones are typical ACL shapes.
  function automatic cal_key_t standard_mask(input int group);
    /* verilator no_inline_task */
    case (group)
      0: return low_prefix_mask(32, 32, 1, 1, 1, 1);
      1: return low_prefix_mask(24, 0, 0, 1, 1, 0);
      2: return low_prefix_mask(0, 16, 0, 0, 1, 0);
      3: return low_prefix_mask(0, 0, 0, 1, 0, 0);
      4: return low_prefix_mask(8, 8, 0, 0, 0, 0);
      5: return low_prefix_mask(0, 0, 0, 0, 1, 1);
      6: return low_prefix_mask(32, 0, 0, 0, 0, 0);
      7: return low_prefix_mask(0, 32, 0, 1, 1, 0);
      8: return low_prefix_mask(16, 16, 0, 0, 1, 0);
      9: return low_prefix_mask(0, 24, 1, 0, 0, 0);
      10: return low_prefix_mask(12, 0, 0, 1, 0, 1);
      11: return low_prefix_mask(20, 20, 0, 0, 0, 0);
      12: return low_prefix_mask(0, 8, 0, 1, 1, 1);
      13: return low_prefix_mask(28, 0, 1, 0, 1, 0);
      14: return low_prefix_mask(0, 0, 1, 1, 1, 0);
      default: return low_prefix_mask(32, 32, 0, 0, 0, 0);
    endcase
  endfunction

  // +skip_rules runs the traffic with an empty rule store, for bring-up.
  task automatic load_masks(input int groups);
    if ($test$plusargs("skip_rules")) return;
    for (int group = 0; group < groups; group++) group_mask(group, standard_mask(group));
  endtask

  // Inserts a rule derived from a flow key; returns the index or -1 when the model
  // sees a duplicate.
  task automatic insert_from_key(input int index, input int group, input cal_key_t key,
                                 output bit error);
    int priority_level;
    priority_level = $urandom_range(65535);
    rule_insert(index, group, priority_level, 16'h1000 + index, key, error);
  endtask

  // COUNTERS
  function automatic logic [APB_ADDR_WIDTH-1:0] counter_addr(input int counter, input bit high);
    return REG_COUNTER0 + APB_ADDR_WIDTH'(COUNTER_STRIDE * counter + (high ? 4 : 0));
  endfunction

  // The low-word read latches the high word, so the pair is one value of the counter.
  task automatic read_counter(input int counter, output logic [63:0] count);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(counter_addr(counter, 1'b0), low);
    reg_read(counter_addr(counter, 1'b1), high);
    count = {high, low};
  endtask

  task automatic read_counters(output longint unsigned counts[NUM_COUNTERS]);
    logic [63:0] count;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      read_counter(index, count);
      counts[index] = count;
    end
  endtask

  // Compares the counters with the model after a drain. Cache counts are exact only when
  // no update was in flight. Each count is the model's at its low-word read, because STALL
  // keeps counting through the reads while a header waits.
  task automatic check_counters(input string phase, input bit cache_exact);
    longint unsigned counts[NUM_COUNTERS];
    read_counters(counts);
    foreach (counts[index]) begin
      if (index == COUNT_HEADER || index == COUNT_RESULT || index == COUNT_EXCEPTION ||
          index == COUNT_STALL || index == COUNT_FRAG_TIMEOUT || (cache_exact && (index == COUNT_HIT || index == COUNT_MISS ||
          index == COUNT_FILL || index == COUNT_EVICT || index == COUNT_SEARCH))) begin
        check(counts[index] == model.count_read[index], $sformatf(
              "%s: %s %0d, model %0d",
              phase,
              cal_counter_e'(index),
              counts[index],
              model.count_read[index]
              ));
      end
    end
    check(model.count_known[COUNT_STALL], $sformatf("%s: STALL not cleared since reset", phase));
    if (cache_exact) begin
      check(counts[COUNT_MERGE] <= counts[COUNT_HIT], $sformatf(
            "%s: MERGE %0d above HIT %0d", phase, counts[COUNT_MERGE], counts[COUNT_HIT]));
      check(counts[COUNT_PROBE] <= NUM_GROUPS * counts[COUNT_SEARCH], $sformatf(
            "%s: PROBE %0d above 16 per search", phase, counts[COUNT_PROBE]));
    end
  endtask

  task automatic clear_counters();
    reg_set(REG_CTRL, {30'd0, 1'b1, model.enable});
  endtask

  // TESTS
  // Every test file is compiled as a class of its own, so that Verilator and the C++ compiler
  // handle each file on its own instead of one process that holds every test.
  class cal_tests_common;
    `include "tests/cal_test_common.svh"
  endclass

  `CAL_TESTS(cal_tests_line_rate, cal_tests_common, "tests/cal_test_line_rate.svh")
  `CAL_TESTS(cal_tests_zipf_order, cal_tests_common, "tests/cal_test_zipf_order.svh")
  `CAL_TESTS(cal_tests_zipf_capacity, cal_tests_common, "tests/cal_test_zipf_capacity.svh")
  `CAL_TESTS(cal_tests_set_conflict, cal_tests_common, "tests/cal_test_set_conflict.svh")
  `CAL_TESTS(cal_tests_profiles, cal_tests_common, "tests/cal_test_profiles.svh")
  `CAL_TESTS(cal_tests_malformed, cal_tests_common, "tests/cal_test_malformed.svh")
  `CAL_TESTS(cal_tests_capacity, cal_tests_common, "tests/cal_test_capacity.svh")
  `CAL_TESTS(cal_tests_reset, cal_tests_common, "tests/cal_test_reset.svh")
  `CAL_TESTS(cal_tests_rule_update, cal_tests_common, "tests/cal_test_rule_update.svh")
  `CAL_TESTS(cal_tests_cases, cal_tests_common, "tests/cal_test_cases.svh")
  `CAL_TESTS(cal_tests_coherence, cal_tests_common, "tests/cal_test_coherence.svh")
  `CAL_TESTS(cal_tests_counters, cal_tests_common, "tests/cal_test_counters.svh")
  `CAL_TESTS(cal_tests_frag, cal_tests_zipf_order, "tests/cal_test_frag.svh")
  `CAL_TESTS(cal_tests_store_full, cal_tests_common, "tests/cal_test_store_full.svh")
  `CAL_TESTS(cal_tests_fill_slot, cal_tests_common, "tests/cal_test_fill_slot.svh")
  `CAL_TESTS(cal_tests_held_update, cal_tests_capacity, "tests/cal_test_held_update.svh")
  `CAL_TESTS(cal_tests_frag_merge, cal_tests_frag, "tests/cal_test_frag_merge.svh")
  `CAL_TESTS(cal_tests_frag_rules, cal_tests_frag, "tests/cal_test_frag_rules.svh")
  `CAL_TESTS(cal_tests_frag_stale, cal_tests_frag, "tests/cal_test_frag_stale.svh")
  `CAL_TESTS(cal_tests_frag_rate, cal_tests_frag, "tests/cal_test_frag_rate.svh")
  `CAL_TESTS(cal_tests_frag_edges, cal_tests_frag_rules, "tests/cal_test_frag_edges.svh")
  `CAL_TESTS(cal_tests_reset_access, cal_tests_reset, "tests/cal_test_reset_access.svh")
  `CAL_TESTS(cal_tests_relocate, cal_tests_common, "tests/cal_test_relocate.svh")
  `CAL_TESTS(cal_tests_frag_wb, cal_tests_frag, "tests/cal_test_frag_wb.svh")
  `CAL_TESTS(cal_tests_registers, cal_tests_profiles, "tests/cal_test_registers.svh")
  `CAL_TESTS(cal_tests_reset_frag, cal_tests_frag, "tests/cal_test_reset_frag.svh")
  `CAL_TESTS(cal_tests_frag_stress, cal_tests_frag, "tests/cal_test_frag_stress.svh")
  `CAL_TESTS(cal_tests_frag_key_cut, cal_tests_frag_rules, "tests/cal_test_frag_key_cut.svh")
  `CAL_TESTS(cal_tests_action_merge, cal_tests_common, "tests/cal_test_action_merge.svh")
  `CAL_TESTS(cal_tests_action_delete, cal_tests_action_merge, "tests/cal_test_action_delete.svh")
  `CAL_TESTS(cal_tests_action_exception, cal_tests_action_merge,
             "tests/cal_test_action_exception.svh")

  initial begin
    int seed;
    // Start high and fall after time zero so that the reset edge is always seen.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle = 0;
    checks = 0;
    errors = 0;
    sequence_number = 0;
    stall_cycles = 0;
    hit_latency_max = 0;
    hit_latency_count = 0;
    latency_max = 0;
    update_cycles_max = 0;
    update_count = 0;
    default_write_cycle = -1;
    exception_write_cycle = -1;
    late_actions_seen = 0;
    res_waiting_q = 1'b0;
    apb_waits = 0;
    apb_errors_seen = 0;
    rss_busy_seen = 0;
    watchdog_fired = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "line_rate";
    model = new();
    reset_scoreboard(0);
    apply_reset(8);
    case (test_name)
      "line_rate": `CAL_RUN(cal_tests_line_rate, test_line_rate)
      "zipf_order": `CAL_RUN(cal_tests_zipf_order, test_zipf_order)
      "zipf_capacity": `CAL_RUN(cal_tests_zipf_capacity, test_zipf_capacity)
      "set_conflict": `CAL_RUN(cal_tests_set_conflict, test_set_conflict)
      "profiles": `CAL_RUN(cal_tests_profiles, test_profiles)
      "malformed": `CAL_RUN(cal_tests_malformed, test_malformed)
      "capacity": `CAL_RUN(cal_tests_capacity, test_capacity)
      "reset": `CAL_RUN(cal_tests_reset, test_reset)
      "rule_update": `CAL_RUN(cal_tests_rule_update, test_rule_update)
      "rule_update_hitless": `CAL_RUN(cal_tests_rule_update, test_rule_update_hitless)
      "cases": `CAL_RUN(cal_tests_cases, test_cases)
      "coh_insert_burst_reown": `CAL_RUN(cal_tests_coherence, test_coh_insert_burst_reown)
      "coh_delete_takeover_order": `CAL_RUN(cal_tests_coherence, test_coh_delete_takeover_order)
      "coh_takeover_same_cycle": `CAL_RUN(cal_tests_coherence, test_coh_takeover_same_cycle)
      "coh_fill_before_install": `CAL_RUN(cal_tests_coherence, test_coh_fill_before_install)
      "coh_tracker_full_wait": `CAL_RUN(cal_tests_coherence, test_coh_tracker_full_wait)
      "coh_commit_waits_prefill": `CAL_RUN(cal_tests_coherence, test_coh_commit_waits_prefill)
      "coh_write_waits_preheader": `CAL_RUN(cal_tests_coherence, test_coh_write_waits_preheader)
      "coh_back_to_back_miss": `CAL_RUN(cal_tests_coherence, test_coh_back_to_back_miss)
      "coh_drained_owner_race": `CAL_RUN(cal_tests_coherence, test_coh_drained_owner_race)
      "coh_update_stale_fill": `CAL_RUN(cal_tests_coherence, test_coh_update_stale_fill)
      "coh_update_index_reuse": `CAL_RUN(cal_tests_coherence, test_coh_update_index_reuse)
      "counters_access": `CAL_RUN(cal_tests_counters, test_counters_access)
      "counters_carry": `CAL_RUN(cal_tests_counters, test_counters_carry)
      "counters_write_event": `CAL_RUN(cal_tests_counters, test_counters_write_event)
      "counters_clear_event": `CAL_RUN(cal_tests_counters, test_counters_clear_event)
      "frag_series": `CAL_RUN(cal_tests_frag, test_frag_series)
      "frag_miss_timeout": `CAL_RUN(cal_tests_frag, test_frag_miss_timeout)
      "frag_dense": `CAL_RUN(cal_tests_frag, test_frag_dense)
      "frag_zipf": `CAL_RUN(cal_tests_frag, test_frag_zipf)
      "frag_tunnel": `CAL_RUN(cal_tests_frag, test_frag_tunnel)
      "frag_order": `CAL_RUN(cal_tests_frag, test_frag_order)
      "frag_behind": `CAL_RUN(cal_tests_frag, test_frag_behind)
      "frag_exception": `CAL_RUN(cal_tests_frag, test_frag_exception)
      "frag_limits": `CAL_RUN(cal_tests_frag, test_frag_limits)
      "store_full": `CAL_RUN(cal_tests_store_full, test_store_full)
      "fill_slot": `CAL_RUN(cal_tests_fill_slot, test_fill_slot)
      "held_update": `CAL_RUN(cal_tests_held_update, test_held_update)
      "frag_merge_timeout": `CAL_RUN(cal_tests_frag_merge, test_frag_merge_timeout)
      "frag_rules": `CAL_RUN(cal_tests_frag_rules, test_frag_rules)
      "frag_stale_wb": `CAL_RUN(cal_tests_frag_stale, test_frag_stale_wb)
      "frag_rate": `CAL_RUN(cal_tests_frag_rate, test_frag_rate)
      "frag_empty_ranges": `CAL_RUN(cal_tests_frag_edges, test_frag_empty_ranges)
      "frag_expired_ways": `CAL_RUN(cal_tests_frag_edges, test_frag_expired_ways)
      "reset_access": `CAL_RUN(cal_tests_reset_access, test_reset_access)
      "relocate": `CAL_RUN(cal_tests_relocate, test_relocate)
      "frag_wb_blocked": `CAL_RUN(cal_tests_frag_wb, test_frag_wb_blocked)
      "frag_second_first": `CAL_RUN(cal_tests_frag_wb, test_frag_second_first)
      "register_map": `CAL_RUN(cal_tests_registers, test_register_map)
      "enable_gate": `CAL_RUN(cal_tests_registers, test_enable_gate)
      "rss_commit_traffic": `CAL_RUN(cal_tests_registers, test_rss_commit_traffic)
      "reset_frag": `CAL_RUN(cal_tests_reset_frag, test_reset_frag)
      "frag_update_churn": `CAL_RUN(cal_tests_frag_stress, test_frag_update_churn)
      "frag_timeout_change": `CAL_RUN(cal_tests_frag_stress, test_frag_timeout_change)
      "frag_key_bytes": `CAL_RUN(cal_tests_frag_stress, test_frag_key_bytes)
      "frag_key_cut": `CAL_RUN(cal_tests_frag_key_cut, test_frag_key_cut)
      "action_merge": `CAL_RUN(cal_tests_action_merge, test_action_merge)
      "action_delete": `CAL_RUN(cal_tests_action_delete, test_action_delete)
      "action_exception": `CAL_RUN(cal_tests_action_exception, test_action_exception)
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

  task automatic finish_test();
    drain();
    check(results_seen > 0 || test_name == "reset", "no results observed");
    if (errors == 0 && checks > 0) begin
      $display("RESULT PASS checks=%0d", checks);
      $finish;
    end else begin
      $fatal(1, "RESULT FAIL errors=%0d checks=%0d", errors, checks);
    end
  endtask

endmodule

bind cal_fce cal_fce_sva u_fce_sva (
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
