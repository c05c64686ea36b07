// Formal harness of the APB slave and its rule command handshake, bound into cal_regs.
module cal_regs_formal
  import cal_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic          [APB_ADDR_WIDTH-1:0] paddr,
    input logic          [APB_DATA_WIDTH-1:0] pwdata,
    input logic          [               3:0] pstrb,
    input logic                               pready,
    input logic                               pslverr,
    input cal_rule_cmd_t                      regs_update_cmd,
    input logic                               regs_update_cmd_valid,
    input logic                               update_regs_done,
    input cal_status_e                        update_regs_status,
    // internal state
    input logic          [RULE_INDEX_WIDTH-1:0] rule_index,
    input logic          [     GROUP_WIDTH-1:0] rule_group,
    input logic          [  PRIORITY_WIDTH-1:0] rule_priority,
    input logic          [    ACTION_WIDTH-1:0] rule_action,
    input logic                                 command_wait
);

  localparam int unsigned RuleInfoGroupShift = 16;

  logic started_q = 1'b0;
  logic setup_q;  // last cycle was a setup phase
  logic waiting_q;  // last cycle was an access phase without pready
  logic read_waited_q;  // last cycle was a read access out of reset without pready
  logic [APB_ADDR_WIDTH-1:0] paddr_q;
  logic pwrite_q;
  logic [APB_DATA_WIDTH-1:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic access;
  logic complete;
  logic command_access;
  logic write_done;
  logic issued_q;  // command passed on in this access, answer not yet seen
  logic [RULE_INDEX_WIDTH-1:0] index_q;
  logic [GROUP_WIDTH-1:0] group_q;
  logic [PRIORITY_WIDTH-1:0] priority_q;
  logic [ACTION_WIDTH-1:0] action_q;

  // RESET
  // Reset is low in the first cycle and free afterwards.
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // APB MASTER
  assign access = psel && penable;
  assign complete = access && pready;
  assign command_access = access && pwrite && (paddr == REG_RULE_CMD) && (pstrb == 4'b1111);
  assign write_done = complete && pwrite && !pslverr;

  always_ff @(posedge clk) begin
    setup_q   <= psel && !penable;
    waiting_q <= access && !pready;
    read_waited_q <= started_q && rst_n && access && !pwrite && !pready;
    paddr_q   <= paddr;
    pwrite_q  <= pwrite;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
  end

  // The master keeps the protocol through reset, because the slave's access flag is taken
  // from the bus of the cycle before, also in the last cycle of reset.
  always_comb begin
    assume (!penable || psel);
    if (setup_q || waiting_q) begin
      assume (access && (paddr == paddr_q) && (pwrite == pwrite_q) && (pwdata == pwdata_q)
          && (pstrb == pstrb_q));
    end else begin
      assume (!penable);
    end
  end

  // UPDATE CONTROLLER
  // It answers a passed-on command once, at the earliest in the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else if (complete || update_regs_done) begin
      issued_q <= 1'b0;
    end else if (regs_update_cmd_valid) begin
      issued_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!update_regs_done || issued_q);
  end

  // RULE STAGING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q    <= '0;
      group_q    <= '0;
      priority_q <= '0;
      action_q   <= '0;
    end else if (write_done) begin
      if (paddr == REG_RULE_INFO) begin
        index_q <= pwdata[RULE_INDEX_WIDTH-1:0];
        group_q <= pwdata[RuleInfoGroupShift+:GROUP_WIDTH];
      end
      if (paddr == REG_RULE_PRIORITY) begin
        priority_q <= pwdata[PRIORITY_WIDTH-1:0];
      end
      if (paddr == REG_RULE_ACTION) begin
        action_q <= pwdata[ACTION_WIDTH-1:0];
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!rst_n) begin
      assert (!pready);
    end else begin
      // every other write completes in its first access cycle, also right after reset, and
      // every read in its second
      assert (!access || !pwrite || command_access || pready);
      assert (!access || pwrite || (pready == read_waited_q));
      assert (!pslverr || complete);
      // a command is passed on once, in the first cycle of its own access
      assert (!regs_update_cmd_valid || (command_access && !issued_q));
      assert (!(command_access && !issued_q) || regs_update_cmd_valid);
      // it completes with its answer, and with pslverr when it failed
      assert (!(command_access && pready) || update_regs_done);
      assert (!(command_access && pready) || (pslverr == (update_regs_status != STATUS_OK)));
      assert (!(command_access && issued_q && !update_regs_done) || !pready);
      // it carries the staged fields written before it
      assert (!regs_update_cmd_valid || ((regs_update_cmd.index == index_q)
          && (regs_update_cmd.group == group_q) && (regs_update_cmd.priority_level == priority_q)
          && (regs_update_cmd.action == action_q)
          && (regs_update_cmd.cmd == cal_cmd_e'(pwdata[1:0]))));
      assert ((rule_index == index_q) && (rule_group == group_q) && (rule_priority == priority_q)
          && (rule_action == action_q));
      assert (command_wait == issued_q);
      assert (!issued_q || (waiting_q && command_access));
    end
  end

endmodule

bind cal_regs cal_regs_formal u_cal_regs_formal (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .pready               (pready),
    .pslverr              (pslverr),
    .regs_update_cmd      (regs_update_cmd),
    .regs_update_cmd_valid(regs_update_cmd_valid),
    .update_regs_done     (update_regs_done),
    .update_regs_status   (update_regs_status),
    .rule_index           (rule_index_q),
    .rule_group           (rule_group_q),
    .rule_priority        (rule_priority_q),
    .rule_action          (rule_action_q),
    .command_wait         (command_wait_q)
);
