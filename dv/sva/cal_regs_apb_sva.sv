// Bound checks of the APB slave timing and of the rule command handshake with its staging.
module cal_regs_apb_sva
  import cal_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic          [  APB_ADDR_WIDTH-1:0] paddr,
    input logic          [  APB_DATA_WIDTH-1:0] pwdata,
    input logic          [                 3:0] pstrb,
    input logic                                 pready,
    input logic                                 pslverr,
    input cal_rule_cmd_t                        regs_update_cmd,
    input logic                                 regs_update_cmd_valid,
    input logic                                 update_regs_done,
    input cal_status_e                          update_regs_status,
    input logic          [RULE_INDEX_WIDTH-1:0] rule_index,
    input logic          [     GROUP_WIDTH-1:0] rule_group,
    input logic          [  PRIORITY_WIDTH-1:0] rule_priority,
    input logic          [    ACTION_WIDTH-1:0] rule_action,
    input logic                                 command_wait
);

  localparam int unsigned RuleInfoGroupShift = 16;
  localparam int unsigned WaitLimit = 16;  // progress bound, not a wait state count

  logic access;
  logic complete;
  logic command_access;
  logic write_done;
  logic issued_q;
  logic [RULE_INDEX_WIDTH-1:0] index_q;
  logic [GROUP_WIDTH-1:0] group_q;
  logic [PRIORITY_WIDTH-1:0] priority_q;
  logic [ACTION_WIDTH-1:0] action_q;
  logic [$clog2(WaitLimit+1)-1:0] wait_q;  // wait states of the access in progress

  assign access = psel && penable;
  assign complete = access && pready;
  assign command_access = access && pwrite && (paddr == REG_RULE_CMD) && (pstrb == 4'b1111);
  assign write_done = complete && pwrite && !pslverr;

  // Command passed on and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else if (complete || update_regs_done) begin
      issued_q <= 1'b0;
    end else if (regs_update_cmd_valid) begin
      issued_q <= 1'b1;
    end
  end

  // Rule fields as written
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

  // Wait states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!access || pready || command_access) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  // RESET
  apb_quiet_in_reset :
  assert property (!rst_n |-> !pready)
  else $error("%m: pready high in reset");

  // ACCESS TIMING
  apb_first_cycle :
  assert property (disable iff (!rst_n) (access && pwrite && !command_access) |-> pready)
  else $error("%m: write other than a rule command waited");

  // Register accesses may take wait states, only a rule command waits for an answer.
  apb_access_completes :
  assert property (disable iff (!rst_n) wait_q < ($clog2(WaitLimit + 1))'(WaitLimit))
  else $error("%m: access to %0h waited %0d cycles", paddr, wait_q);

  apb_error_completes :
  assert property (disable iff (!rst_n) pslverr |-> complete)
  else $error("%m: pslverr outside a completing access");

  // RULE COMMAND
  apb_controller_answers_issued :
  assert property (disable iff (!rst_n) update_regs_done |-> issued_q)
  else $error("%m: answer without a command");

  apb_command_once :
  assert property (disable iff (!rst_n) regs_update_cmd_valid |-> (command_access && !issued_q))
  else $error("%m: command passed on twice or outside its access");

  apb_command_passed :
  assert property (disable iff (!rst_n) (command_access && !issued_q) |-> regs_update_cmd_valid)
  else $error("%m: rule command write not passed on");

  apb_command_waits :
  assert property (disable iff (!rst_n) (command_access && pready) |-> update_regs_done)
  else $error("%m: rule command completed before its answer");

  apb_command_error :
  assert property (disable iff (!rst_n) (command_access && pready) |->
      (pslverr == (update_regs_status != STATUS_OK)))
  else $error("%m: rule command pslverr differs from its status");

  apb_command_staged :
  assert property (disable iff (!rst_n) regs_update_cmd_valid |-> ((regs_update_cmd.index ==
      index_q) && (regs_update_cmd.group == group_q) && (regs_update_cmd.priority_level ==
      priority_q) && (regs_update_cmd.action == action_q)
      && (regs_update_cmd.cmd == cal_cmd_e'(pwdata[1:0]))))
  else $error("%m: command fields differ from the staged registers");

  apb_staging_agree :
  assert property (disable iff (!rst_n) ((rule_index == index_q) && (rule_group == group_q)
      && (rule_priority == priority_q) && (rule_action == action_q)))
  else $error("%m: staging registers differ from the writes");

  apb_wait_matches :
  assert property (disable iff (!rst_n) command_wait == issued_q)
  else $error("%m: wait flag differs from the command in flight");

endmodule

bind cal_regs cal_regs_apb_sva u_cal_regs_apb_sva (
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
