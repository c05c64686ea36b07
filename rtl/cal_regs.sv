// APB4 register slave with configuration, rule staging and event counters.
module cal_regs
  import cal_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic          [APB_ADDR_WIDTH-1:0] paddr,
    input  logic          [APB_DATA_WIDTH-1:0] pwdata,
    input  logic          [               3:0] pstrb,
    // Protection attributes do not change any access.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [               2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               pready,
    output logic          [APB_DATA_WIDTH-1:0] prdata,
    output logic                               pslverr,
    output cal_cfg_t                           cfg,
    output cal_rule_cmd_t                      regs_update_cmd,
    output logic                               regs_update_cmd_valid,
    input  logic                               update_regs_done,
    input  cal_status_e                        update_regs_status,
    input  logic                               update_busy,
    input  logic          [              31:0] update_cycles,
    output logic                               regs_hash_write,
    input  logic          [APB_DATA_WIDTH-1:0] hash_regs_rdata,
    input  logic                               hash_regs_error,
    input  logic                               hash_regs_needs_empty,
    input  logic                               hash_rss_shadow_free,
    input  logic                               hash_rss_bank,
    input  logic                               search_init_done,
    input  logic                               engine_empty,
    input  cal_events_t                        events
);

  // Field positions
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlClearBit = 1;
  localparam int unsigned StatusInitDoneBit = 0;
  localparam int unsigned StatusUpdateBusyBit = 1;
  localparam int unsigned StatusShadowFreeBit = 2;
  localparam int unsigned StatusActiveBankBit = 3;
  localparam int unsigned StatusEngineEmptyBit = 4;
  localparam int unsigned PortCfgRssShift = 8;
  localparam int unsigned RuleInfoGroupShift = 16;
  localparam int unsigned RuleStatusBusyBit = 8;
  localparam int unsigned FieldWidth = 16;
  localparam int unsigned PortCfgRssWidth = $bits(cal_rss_set_t);
  localparam int unsigned PortIndexWidth = $clog2(NUM_PORTS);
  localparam int unsigned RuleValueIndexWidth = $clog2(RULE_VALUE_WORDS);
  localparam int unsigned CounterIndexWidth = $clog2(NUM_COUNTERS);
  localparam int unsigned CounterStrideBits = $clog2(COUNTER_STRIDE);
  localparam int unsigned CounterWordWidth = COUNTER_WIDTH / 2;
  localparam int unsigned RuleValuePadWidth = RULE_VALUE_WORDS * APB_DATA_WIDTH - KEY_WIDTH;
  localparam int unsigned RuleValueLastBits = APB_DATA_WIDTH - RuleValuePadWidth;
  localparam logic [3:0] StrobeAll = 4'b1111;

  // Access decode
  logic access_q;  // access phase, from the bus of the cycle before
  logic write_access;
  logic read_first;
  logic read_ready_q;
  logic access_error;
  logic address_aligned;
  logic strobe_error;
  logic select_id;
  logic select_ctrl;
  logic select_status;
  logic select_vxlan_port;
  logic select_port_cfg;
  logic select_default_action;
  logic select_exception_action;
  logic select_frag_timeout;
  logic select_frag_prescale;
  logic select_hash_window;
  logic hash_error;
  logic select_rule_value;
  logic select_rule_info;
  logic select_rule_priority;
  logic select_rule_action;
  logic select_rule_cmd;
  logic select_rule_status;
  logic select_update_cycles;
  logic select_counter;
  logic select_read_only;
  logic select_local;
  logic local_error;
  logic command_write;
  logic command_error;
  logic command_wait;
  logic local_write;
  logic [APB_ADDR_WIDTH-1:0] port_cfg_offset;
  logic [APB_ADDR_WIDTH-1:0] rule_value_offset;
  logic [APB_ADDR_WIDTH-1:0] counter_offset;
  logic [PortIndexWidth-1:0] port_index;
  logic [RuleValueIndexWidth-1:0] rule_value_index;
  logic [CounterIndexWidth-1:0] counter_index;
  logic counter_high;
  logic [APB_DATA_WIDTH-1:0] read_value;
  logic [APB_DATA_WIDTH-1:0] prdata_q;
  logic read_error_q;
  logic [APB_ADDR_WIDTH-1:0] address_q;
  logic write_q;
  logic strobe_error_q;

  // Registers
  cal_cfg_t cfg_q;
  cal_key_t rule_value_q;
  logic [GROUP_WIDTH-1:0] rule_group_q;
  logic [PRIORITY_WIDTH-1:0] rule_priority_q;
  logic [RULE_INDEX_WIDTH-1:0] rule_index_q;
  logic [ACTION_WIDTH-1:0] rule_action_q;
  cal_status_e rule_status_q;
  logic command_wait_q;
  logic counters_clear;
  logic [NUM_COUNTERS-1:0] counter_event;
  logic [NUM_COUNTERS-1:0] counter_write_low;
  logic [NUM_COUNTERS-1:0] counter_write_high;
  logic [NUM_COUNTERS-1:0] counter_read_low;
  logic [NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] counter_q;
  logic [NUM_COUNTERS-1:0][COUNTER_WIDTH-1:0] counter_next;
  logic [NUM_COUNTERS-1:0][CounterWordWidth-1:0] counter_latch_q;  // high word at the LO read
  logic [RULE_VALUE_WORDS*APB_DATA_WIDTH-1:0] rule_value_padded;

  // ADDRESS DECODE

  // The transfer is captured in its setup phase, and access_q marks the access phase from the
  // same bus signals one cycle late. No port input then reaches pready, pslverr or prdata within
  // a cycle. The capture repeats while an access phase waits, also through reset, so these flops
  // need no reset: an access that waits through reset is decoded in the first cycle after it.
  always_ff @(posedge clk) begin
    if (psel && !(penable && pready)) begin
      address_q      <= paddr;
      write_q        <= pwrite;
      strobe_error_q <= pwrite && (pstrb != StrobeAll);
    end
  end

  always_ff @(posedge clk) begin
    access_q <= psel && !(penable && pready);
  end

  assign write_access = access_q && write_q;
  assign read_first = access_q && !write_q && !read_ready_q;
  assign address_aligned = (address_q[1:0] == 2'b00);
  assign strobe_error = strobe_error_q;

  assign port_cfg_offset = address_q - REG_PORT_CFG0;
  assign rule_value_offset = address_q - REG_RULE_VALUE0;
  assign counter_offset = address_q - REG_COUNTER0;
  assign port_index = port_cfg_offset[2+:PortIndexWidth];
  assign rule_value_index = rule_value_offset[2+:RuleValueIndexWidth];
  assign counter_index = counter_offset[CounterStrideBits+:CounterIndexWidth];
  assign counter_high = counter_offset[2];

  assign select_id = (address_q == REG_ID);
  assign select_ctrl = (address_q == REG_CTRL);
  assign select_status = (address_q == REG_STATUS);
  assign select_vxlan_port = (address_q == REG_VXLAN_PORT);
  assign select_port_cfg = address_aligned && (address_q >= REG_PORT_CFG0) &&
      (32'(port_cfg_offset) < NUM_PORTS * 4);
  assign select_default_action = (address_q == REG_DEFAULT_ACTION);
  assign select_exception_action = (address_q == REG_EXCEPTION_ACTION);
  assign select_frag_timeout = (address_q == REG_FRAG_TIMEOUT);
  assign select_frag_prescale = (address_q == REG_FRAG_PRESCALE);
  assign select_hash_window = (address_q >= REG_RSS_CTRL) && (address_q <= REG_HASH_WINDOW_LAST);
  assign select_rule_value = address_aligned && (address_q >= REG_RULE_VALUE0) &&
      (32'(rule_value_offset) < RULE_VALUE_WORDS * 4);
  assign select_rule_info = (address_q == REG_RULE_INFO);
  assign select_rule_priority = (address_q == REG_RULE_PRIORITY);
  assign select_rule_action = (address_q == REG_RULE_ACTION);
  assign select_rule_cmd = (address_q == REG_RULE_CMD);
  assign select_rule_status = (address_q == REG_RULE_STATUS);
  assign select_update_cycles = (address_q == REG_UPDATE_CYCLES);
  assign select_counter = address_aligned && (address_q >= REG_COUNTER0) &&
      (32'(counter_offset) < NUM_COUNTERS * COUNTER_STRIDE);

  assign select_read_only = select_id || select_status || select_rule_status ||
      select_update_cycles;
  assign select_local = select_id || select_ctrl || select_status || select_vxlan_port ||
      select_port_cfg || select_default_action || select_exception_action ||
      select_frag_timeout || select_frag_prescale || select_rule_value || select_rule_info ||
      select_rule_priority || select_rule_action || select_rule_cmd || select_rule_status ||
      select_update_cycles || select_counter;

  // ACCESS CONTROL

  assign local_error = !select_hash_window && (!select_local || (write_q && select_read_only));
  assign local_write = write_access && !strobe_error && !local_error;
  assign command_write = write_access && select_rule_cmd && !strobe_error;
  assign command_error = update_regs_done && (update_regs_status != STATUS_OK);

  // A command write stays in its access phase until the update controller answers. Only its
  // first access cycle is passed on, so the command is issued exactly once.
  assign regs_update_cmd_valid = command_write && !command_wait_q;
  assign command_wait = command_write && !update_regs_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_wait_q <= 1'b0;
    end else if (command_write) begin
      command_wait_q <= !update_regs_done;
    end
  end

  // A read holds pready low in its first access cycle while its data is registered. Writes
  // complete in their first access cycle, a rule command when the controller answers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ready_q <= 1'b0;
    end else begin
      read_ready_q <= read_first;
    end
  end

  // The synchronized reset is a flop output, so it may gate pready directly. That keeps every
  // port quiet in reset and lets a write complete in the first cycle after it.
  assign pready = rst_n && access_q && !command_wait && !read_first;

  // cal_hash decodes the transfer from the bus in the cycle before the access phase and returns
  // its read word and refusal from flops. Only the engine can change in between, so its empty
  // check for a cache key write is made here.
  assign hash_error = hash_regs_error || (hash_regs_needs_empty && !engine_empty);
  assign access_error = strobe_error || local_error || (select_hash_window && hash_error) ||
      (command_write && command_error);
  assign pslverr = pready && (write_q ? access_error : read_error_q);

  assign regs_hash_write = write_access && select_hash_window && !strobe_error;

  // CONFIGURATION REGISTERS

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else begin
      if (local_write && select_ctrl) begin
        cfg_q.enable <= pwdata[CtrlEnableBit];
      end
      if (local_write && select_vxlan_port) begin
        cfg_q.vxlan_port <= pwdata[L4_PORT_WIDTH-1:0];
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (local_write && select_port_cfg && (32'(port_index) == port)) begin
          cfg_q.port_cfg[port].profile <= cal_profile_e'(pwdata[1:0]);
          cfg_q.port_cfg[port].rss_set <= pwdata[PortCfgRssShift+:PortCfgRssWidth];
        end
      end
      if (local_write && select_default_action) begin
        cfg_q.default_action <= pwdata[ACTION_WIDTH-1:0];
      end
      if (local_write && select_exception_action) begin
        cfg_q.exception_action <= pwdata[ACTION_WIDTH-1:0];
      end
      if (local_write && select_frag_timeout) begin
        cfg_q.frag_timeout <= pwdata[FieldWidth-1:0];
      end
      if (local_write && select_frag_prescale) begin
        cfg_q.frag_prescale <= pwdata[FieldWidth-1:0];
      end
    end
  end

  assign cfg = cfg_q;

  // RULE STAGING

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_value_q <= '0;
    end else begin
      for (int unsigned word = 0; word < RULE_VALUE_WORDS - 1; word++) begin
        if (local_write && select_rule_value && (32'(rule_value_index) == word)) begin
          rule_value_q[word*APB_DATA_WIDTH+:APB_DATA_WIDTH] <= pwdata;
        end
      end
      if (local_write && select_rule_value && (32'(rule_value_index) == RULE_VALUE_WORDS - 1)) begin
        rule_value_q[KEY_WIDTH-1-:RuleValueLastBits] <= pwdata[RuleValueLastBits-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_index_q <= '0;
      rule_group_q <= '0;
    end else if (local_write && select_rule_info) begin
      rule_index_q <= pwdata[RULE_INDEX_WIDTH-1:0];
      rule_group_q <= pwdata[RuleInfoGroupShift+:GROUP_WIDTH];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_priority_q <= '0;
    end else if (local_write && select_rule_priority) begin
      rule_priority_q <= pwdata[PRIORITY_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_action_q <= '0;
    end else if (local_write && select_rule_action) begin
      rule_action_q <= pwdata[ACTION_WIDTH-1:0];
    end
  end

  always_comb begin
    regs_update_cmd                = '0;
    regs_update_cmd.cmd            = cal_cmd_e'(pwdata[1:0]);
    regs_update_cmd.value          = rule_value_q;
    regs_update_cmd.group          = rule_group_q;
    regs_update_cmd.priority_level = rule_priority_q;
    regs_update_cmd.index          = rule_index_q;
    regs_update_cmd.action         = rule_action_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_status_q <= STATUS_OK;
    end else if (command_write && update_regs_done) begin
      rule_status_q <= update_regs_status;
    end
  end

  // EVENT COUNTERS

  assign counter_event[COUNT_HIT]          = events.hit;
  assign counter_event[COUNT_MISS]         = events.miss;
  assign counter_event[COUNT_MERGE]        = events.merge;
  assign counter_event[COUNT_FILL]         = events.fill;
  assign counter_event[COUNT_EVICT]        = events.evict;
  assign counter_event[COUNT_EXCEPTION]    = events.exception;
  assign counter_event[COUNT_FRAG_TIMEOUT] = events.frag_timeout;
  assign counter_event[COUNT_HEADER]       = events.header;
  assign counter_event[COUNT_RESULT]       = events.result;
  assign counter_event[COUNT_SEARCH]       = events.search;
  assign counter_event[COUNT_PROBE]        = events.probe;
  assign counter_event[COUNT_STALL]        = events.stall;

  // A clear or a word write in the cycle of an event drops the event.
  assign counters_clear                    = local_write && select_ctrl && pwdata[CtrlClearBit];

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter_access
    assign counter_write_low[counter] = local_write && select_counter &&
        (32'(counter_index) == counter) && !counter_high;
    assign counter_write_high[counter] = local_write && select_counter &&
        (32'(counter_index) == counter) && counter_high;
    assign counter_read_low[counter] = read_first && select_counter &&
        (32'(counter_index) == counter) && !counter_high;
  end

  always_comb begin
    counter_next = counter_q;
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (counters_clear) begin
        counter_next[counter] = '0;
      end else if (counter_write_low[counter]) begin
        counter_next[counter][CounterWordWidth-1:0] = pwdata;
      end else if (counter_write_high[counter]) begin
        counter_next[counter][COUNTER_WIDTH-1:CounterWordWidth] = pwdata;
      end else if (counter_event[counter]) begin
        counter_next[counter] = counter_q[counter] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      counter_q <= counter_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_latch_q <= '0;
    end else begin
      for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
        if (counter_read_low[counter]) begin
          counter_latch_q[counter] <= counter_next[counter][COUNTER_WIDTH-1:CounterWordWidth];
        end
      end
    end
  end

  // READ DATA
  // A low word is read from the counter's next value, which is the count at the start of the
  // cycle in which the read completes. The latch takes the high word of the same value.

  assign rule_value_padded = {RuleValuePadWidth'(0), rule_value_q};

  always_comb begin
    read_value = '0;
    if (select_hash_window) begin
      read_value = hash_regs_rdata;
    end else if (select_id) begin
      read_value = CAL_ID_VALUE;
    end else if (select_ctrl) begin
      read_value[CtrlEnableBit] = cfg_q.enable;
    end else if (select_status) begin
      read_value[StatusInitDoneBit]    = search_init_done;
      read_value[StatusUpdateBusyBit]  = update_busy;
      read_value[StatusShadowFreeBit]  = hash_rss_shadow_free;
      read_value[StatusActiveBankBit]  = hash_rss_bank;
      read_value[StatusEngineEmptyBit] = engine_empty;
    end else if (select_vxlan_port) begin
      read_value[L4_PORT_WIDTH-1:0] = cfg_q.vxlan_port;
    end else if (select_port_cfg) begin
      read_value[1:0] = cfg_q.port_cfg[port_index].profile;
      read_value[PortCfgRssShift+:PortCfgRssWidth] = cfg_q.port_cfg[port_index].rss_set;
    end else if (select_default_action) begin
      read_value[ACTION_WIDTH-1:0] = cfg_q.default_action;
    end else if (select_exception_action) begin
      read_value[ACTION_WIDTH-1:0] = cfg_q.exception_action;
    end else if (select_frag_timeout) begin
      read_value[FieldWidth-1:0] = cfg_q.frag_timeout;
    end else if (select_frag_prescale) begin
      read_value[FieldWidth-1:0] = cfg_q.frag_prescale;
    end else if (select_rule_value) begin
      for (int unsigned word = 0; word < RULE_VALUE_WORDS; word++) begin
        if (32'(rule_value_index) == word) begin
          read_value = rule_value_padded[word*APB_DATA_WIDTH+:APB_DATA_WIDTH];
        end
      end
    end else if (select_rule_info) begin
      read_value[RULE_INDEX_WIDTH-1:0] = rule_index_q;
      read_value[RuleInfoGroupShift+:GROUP_WIDTH] = rule_group_q;
    end else if (select_rule_priority) begin
      read_value[PRIORITY_WIDTH-1:0] = rule_priority_q;
    end else if (select_rule_action) begin
      read_value[ACTION_WIDTH-1:0] = rule_action_q;
    end else if (select_rule_status) begin
      read_value[3:0] = rule_status_q;
      read_value[RuleStatusBusyBit] = update_busy;
    end else if (select_update_cycles) begin
      read_value = update_cycles;
    end else if (select_counter) begin
      for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
        if ((32'(counter_index) == counter) && counter_high) begin
          read_value = counter_latch_q[counter];
        end else if (32'(counter_index) == counter) begin
          read_value = counter_next[counter][CounterWordWidth-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q     <= '0;
      read_error_q <= 1'b0;
    end else if (read_first) begin
      prdata_q     <= access_error ? '0 : read_value;
      read_error_q <= access_error;
    end else if (read_ready_q) begin
      prdata_q <= '0;
    end
  end

  assign prdata = prdata_q;

endmodule
