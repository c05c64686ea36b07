// Rule command controller: prepare, update point, rule store write and commit.
module cal_update_ctrl
  import cal_pkg::*;
  import cal_search_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // command from the register block
    input cal_rule_cmd_t regs_update_cmd,
    input logic regs_update_cmd_valid,
    output logic update_regs_done,
    output cal_status_e update_regs_status,
    output logic update_busy,
    output logic update_epoch,
    output logic [31:0] update_cycles,
    // headers in flight
    input logic [7:0] parser_valid_stages,
    input logic [7:0] parser_epoch_stages,
    input logic [2:0] cache_valid_stages,
    input logic [2:0] cache_epoch_stages,
    // flow cache and miss tracker
    output logic update_cache_pending_valid,
    output logic update_cache_pending_insert,
    output cal_key_t update_cache_pending_value,
    output cal_key_t update_cache_pending_mask,
    output logic [RULE_INDEX_WIDTH-1:0] update_cache_pending_index,
    output logic update_cache_scrub_start,
    input logic cache_update_scrub_done,
    input logic [1:0] tracker_update_epoch_busy,
    // rule search
    input logic search_init_done,
    output logic update_search_patch_valid,
    output logic update_search_patch_insert,
    output cal_store_slot_t update_search_patch_slot,
    output logic update_search_hold,
    output logic update_search_generation,
    output logic update_search_mask_read,
    output logic [GROUP_WIDTH-1:0] update_search_mask_read_group,
    output logic update_search_mask_write,
    output logic [GROUP_WIDTH-1:0] update_search_mask_write_group,
    output cal_key_t update_search_mask_write_data,
    output logic [STORE_BANKS-1:0] update_search_bank_enable,
    output logic [STORE_BANKS-1:0] update_search_bank_write,
    output logic [STORE_BANKS-1:0][STORE_ROW_WIDTH-1:0] update_search_bank_row,
    output cal_store_row_t [STORE_BANKS-1:0] update_search_bank_wdata,
    output logic update_search_act_valid,
    output logic update_search_act_write,
    output logic [RULE_INDEX_WIDTH-1:0] update_search_act_index,
    output cal_act_entry_t update_search_act_wdata,
    output logic update_search_group_valid,
    output logic update_search_group_insert,
    output logic [GROUP_WIDTH-1:0] update_search_group_id,
    output logic [PRIORITY_WIDTH-1:0] update_search_group_priority,
    input cal_key_t search_update_mask_rdata,
    input cal_store_row_t [STORE_BANKS-1:0] search_update_bank_rdata,
    input logic search_update_act_grant,
    input cal_act_entry_t search_update_act_rdata,
    input logic [NUM_GROUPS-1:0] search_update_group_nonempty,
    input logic search_update_group_busy,
    input logic [1:0] search_update_epoch_busy,
    input logic [1:0] search_update_generation_busy
);

  localparam int unsigned HoldLead = 2;  // hold cycles before the controller drives a bank
  localparam int unsigned HoldCountWidth = $clog2(HoldLead);
  localparam int unsigned FixSlots = RELOC_STEPS - 1;

  typedef enum logic [4:0] {
    StateIdle,
    StateMaskWrite,
    StateMaskRead,
    StateMaskWait,
    StateHash,
    StateRowRead,
    StateRowWait,
    StateRowCheck,
    StateRelocate,
    StateRelocateWait,
    StateRelocateLast,
    StatePlan,
    StateActWrite,
    StateDeleteIndex,
    StateRespond,
    StateDrain,
    StateHoldWait,
    StateStoreRead,
    StateStoreWait,
    StateStoreWrite,
    StateFixRead,
    StateFixData,
    StateFixWrite,
    StateDeleteAct,
    StateGroup,
    StateGroupWait,
    StateCommit
  } state_e;

  state_e state_q;
  state_e state_d;

  // COMMAND
  cal_rule_cmd_t cmd_q;
  logic cmd_accept;
  logic cmd_reject;
  logic finish;
  cal_status_e finish_status;
  logic done_q;
  cal_status_e status_q;
  logic busy_q;
  logic hold_q;
  logic hold_set;
  logic hold_clear;
  logic epoch_q;
  logic generation_q;
  logic patch_valid_q;
  logic [31:0] cycles_q;
  logic [31:0] update_cycles_q;
  logic pre_update_headers;
  logic update_point;
  logic commit_ready;
  cal_key_t mask_q;

  // ACTION RAM ACCESS
  logic act_valid_q;
  logic act_write_q;
  logic [RULE_INDEX_WIDTH-1:0] act_index_q;
  cal_act_entry_t act_wdata_q;
  logic act_sent_q;
  logic act_return_q;
  logic act_start;
  logic act_start_write;
  logic [RULE_INDEX_WIDTH-1:0] act_start_index;
  cal_act_entry_t act_start_wdata;
  logic info_valid_q;
  cal_act_entry_t info_q;

  // RELOCATION SEARCH
  cal_key_t masked_value;
  logic reloc_load;
  logic reloc_read;
  logic reloc_read_enable;
  logic [STORE_BANKS-1:0][STORE_ROW_WIDTH-1:0] reloc_read_row;
  logic reloc_read_last;
  logic row_duplicate;
  logic row_free;
  logic duplicate_q;
  logic plan_found;
  cal_store_loc_t plan_loc;
  logic plan_take;
  logic path_advance;
  cal_store_loc_t path_dst_loc;
  cal_store_loc_t path_src_loc;
  logic path_move;
  logic [STORE_OTHER_KEPT_WIDTH-1:0] path_other_kept;

  // STORE WRITE
  logic [HoldCountWidth-1:0] hold_count_q;
  cal_store_loc_t dst_loc;
  cal_store_loc_t src_loc;
  cal_store_slot_t new_slot;
  cal_store_slot_t moved_slot;
  cal_store_row_t write_row;
  logic [GROUP_WIDTH-1:0] delete_group_q;
  logic [$clog2(FixSlots+1)-1:0] fix_count_q;
  logic [$clog2(FixSlots+1)-1:0] fix_position_q;
  logic [FixSlots-1:0][RULE_INDEX_WIDTH-1:0] fix_index_q;
  cal_store_loc_t [FixSlots-1:0] fix_loc_q;

  // COMMAND INTAKE
  // A command that meets an update in flight, or the init sweep, completes at once with BUSY.
  assign cmd_accept = regs_update_cmd_valid && (state_q == StateIdle) && search_init_done;
  assign cmd_reject = regs_update_cmd_valid && (state_q != StateIdle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_accept) begin
      cmd_q <= regs_update_cmd;
    end else if (state_q == StateHash) begin
      cmd_q.value <= masked_value;
    end
  end

  // RELOCATION SEARCH
  assign masked_value = cmd_q.value & search_update_mask_rdata;
  assign reloc_load   = (state_q == StateHash);
  assign reloc_read   = (state_q == StateRowRead) || (state_q == StateRelocate);
  assign plan_take    = (state_q == StatePlan) && (state_d == StateActWrite);
  assign path_advance = (state_q == StateStoreWrite) && (cmd_q.cmd != CMD_DELETE) && path_move;

  cal_update_reloc u_reloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (reloc_load),
      .new_value      (masked_value),
      .rule_group     (cmd_q.group),
      .rule_value     (cmd_q.value),
      .read_step      (reloc_read),
      .bank_rdata     (search_update_bank_rdata),
      .path_start     (plan_take),
      .path_advance   (path_advance),
      .read_enable    (reloc_read_enable),
      .read_row       (reloc_read_row),
      .read_last      (reloc_read_last),
      .row_duplicate  (row_duplicate),
      .row_free       (row_free),
      .plan_found     (plan_found),
      .plan_loc       (plan_loc),
      .path_dst_loc   (path_dst_loc),
      .path_src_loc   (path_src_loc),
      .path_move      (path_move),
      .path_other_kept(path_other_kept)
  );

  // The group mask stays with the command for the stale test of the flow cache.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (state_q == StateHash) begin
      mask_q <= search_update_mask_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duplicate_q <= 1'b0;
    end else if (state_q == StateRowCheck) begin
      duplicate_q <= row_duplicate;
    end
  end

  // STORE WRITE
  // Moves go farthest first. A moved rule is copied before its old slot is overwritten, so a
  // probe, which reads both rows of a rule in one cycle, always finds it. Rows read here come
  // back from the rule search's read register two cycles after the read.
  assign new_slot = '{
          valid: 1'b1,
          value: cmd_q.value,
          group: cmd_q.group,
          priority_level: cmd_q.priority_level,
          index: cmd_q.index,
          other_row: '0
      };

  always_comb begin
    dst_loc = (cmd_q.cmd == CMD_DELETE) ? info_q.loc : path_dst_loc;
    src_loc = path_src_loc;
    moved_slot = search_update_bank_rdata[src_loc.bank][src_loc.slot];
    write_row = search_update_bank_rdata[dst_loc.bank];
    if (cmd_q.cmd == CMD_DELETE) begin
      write_row[dst_loc.slot].valid = 1'b0;
    end else if (path_move) begin
      write_row[dst_loc.slot] = moved_slot;
      write_row[dst_loc.slot].other_row = path_other_kept;
    end else begin
      write_row[dst_loc.slot] = new_slot;
      write_row[dst_loc.slot].other_row = path_other_kept;
    end
  end

  always_comb begin
    update_search_bank_enable = '0;
    update_search_bank_write  = '0;
    update_search_bank_row    = '0;
    update_search_bank_wdata  = '0;
    case (state_q)
      StateRowRead, StateRelocate: begin
        update_search_bank_enable = {STORE_BANKS{reloc_read_enable}};
        update_search_bank_row    = reloc_read_row;
      end
      StateStoreRead: begin
        update_search_bank_enable[dst_loc.bank] = 1'b1;
        update_search_bank_row[dst_loc.bank]    = dst_loc.row;
        if ((cmd_q.cmd != CMD_DELETE) && path_move) begin
          update_search_bank_enable[src_loc.bank] = 1'b1;
          update_search_bank_row[src_loc.bank]    = src_loc.row;
        end
      end
      StateStoreWrite: begin
        update_search_bank_enable[dst_loc.bank] = 1'b1;
        update_search_bank_write[dst_loc.bank]  = 1'b1;
        update_search_bank_row[dst_loc.bank]    = dst_loc.row;
        update_search_bank_wdata[dst_loc.bank]  = write_row;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_count_q    <= '0;
      fix_position_q <= '0;
      fix_index_q    <= '0;
      fix_loc_q      <= '0;
      delete_group_q <= '0;
    end else begin
      if (plan_take) begin
        fix_count_q <= '0;
      end else if (path_advance) begin
        fix_index_q[fix_count_q] <= moved_slot.index;
        fix_loc_q[fix_count_q]   <= dst_loc;
        fix_count_q              <= fix_count_q + 1'b1;
      end
      if ((state_q == StateStoreWrite) && (cmd_q.cmd == CMD_DELETE)) begin
        delete_group_q <= search_update_bank_rdata[dst_loc.bank][dst_loc.slot].group;
      end
      if (state_q == StateHoldWait) begin
        fix_position_q <= '0;
      end else if ((state_q == StateFixWrite) && !act_valid_q) begin
        fix_position_q <= fix_position_q + 1'b1;
      end
    end
  end

  // ACTION RAM ACCESS
  // One access at a time, held until the rule search grants it. Read data comes back through
  // the rule search's read register two cycles after the grant.
  always_comb begin
    act_start       = 1'b0;
    act_start_write = 1'b0;
    act_start_index = cmd_q.index;
    act_start_wdata = '0;
    if (cmd_accept && ((regs_update_cmd.cmd == CMD_INSERT) ||
                       (regs_update_cmd.cmd == CMD_DELETE))) begin
      act_start       = 1'b1;
      act_start_index = regs_update_cmd.index;
    end else if ((state_q == StatePlan) && (state_d == StateActWrite)) begin
      act_start       = 1'b1;
      act_start_write = 1'b1;
      act_start_wdata = '{in_use: 1'b1, action: cmd_q.action, loc: plan_loc};
    end else if ((state_q == StateFixRead) && (fix_position_q != fix_count_q)) begin
      act_start       = 1'b1;
      act_start_index = fix_index_q[fix_position_q];
    end else if ((state_q == StateFixData) && act_return_q) begin
      act_start           = 1'b1;
      act_start_write     = 1'b1;
      act_start_index     = fix_index_q[fix_position_q];
      act_start_wdata     = search_update_act_rdata;
      act_start_wdata.loc = fix_loc_q[fix_position_q];
    end else if ((state_q == StateStoreWrite) && (cmd_q.cmd == CMD_DELETE)) begin
      act_start              = 1'b1;
      act_start_write        = 1'b1;
      act_start_wdata        = info_q;
      act_start_wdata.in_use = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q  <= 1'b0;
      act_sent_q   <= 1'b0;
      act_return_q <= 1'b0;
    end else begin
      if (act_start) begin
        act_valid_q <= 1'b1;
      end else if (search_update_act_grant) begin
        act_valid_q <= 1'b0;
      end
      act_sent_q   <= search_update_act_grant && !act_write_q;
      act_return_q <= act_sent_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_write_q <= 1'b0;
      act_index_q <= '0;
      act_wdata_q <= '0;
    end else if (act_start) begin
      act_write_q <= act_start_write;
      act_index_q <= act_start_index;
      act_wdata_q <= act_start_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_valid_q <= 1'b0;
      info_q       <= '0;
    end else if (cmd_accept) begin
      info_valid_q <= 1'b0;
    end else if (act_return_q && (state_q != StateFixData)) begin
      info_valid_q <= 1'b1;
      info_q       <= search_update_act_rdata;
    end
  end

  assign update_search_act_valid = act_valid_q;
  assign update_search_act_write = act_write_q;
  assign update_search_act_index = act_index_q;
  assign update_search_act_wdata = act_wdata_q;

  // COMMIT CONDITIONS
  // Besides the searches that started before the store write, the commit waits for the scrub
  // and for every pre-update miss entry to resolve its fill, because a pre-update fill that
  // lands after commit would no longer be tested for staleness.
  assign commit_ready = !search_update_generation_busy[!generation_q] && cache_update_scrub_done
      && !tracker_update_epoch_busy[!epoch_q];

  // DRAIN
  assign pre_update_headers = |(parser_valid_stages & (parser_epoch_stages ^ {8{epoch_q}})) ||
      |(cache_valid_stages & (cache_epoch_stages ^ {3{epoch_q}}));

  // STATE MACHINE
  always_comb begin
    state_d       = state_q;
    finish        = 1'b0;
    finish_status = STATUS_OK;
    hold_set      = 1'b0;
    hold_clear    = 1'b0;
    case (state_q)
      StateIdle: begin
        if (regs_update_cmd_valid) begin
          finish  = 1'b1;
          state_d = StateRespond;
          if (!search_init_done) begin
            finish_status = STATUS_BUSY;
          end else begin
            case (regs_update_cmd.cmd)
              CMD_INSERT: begin
                finish   = 1'b0;
                hold_set = 1'b1;
                state_d  = StateMaskRead;
              end
              CMD_DELETE: begin
                finish  = 1'b0;
                state_d = StateDeleteIndex;
              end
              CMD_MASK: begin
                if (search_update_group_nonempty[regs_update_cmd.group]) begin
                  finish_status = STATUS_GROUP_BUSY;
                end else begin
                  finish   = 1'b0;
                  hold_set = 1'b1;
                  state_d  = StateMaskWrite;
                end
              end
              default: finish_status = STATUS_BAD_COMMAND;
            endcase
          end
        end
      end
      StateMaskWrite: begin
        finish     = 1'b1;
        hold_clear = 1'b1;
        state_d    = StateRespond;
      end
      StateMaskRead:     state_d = StateMaskWait;
      StateMaskWait:     state_d = StateHash;
      StateHash:         state_d = StateRowRead;
      StateRowRead:      state_d = StateRowWait;
      StateRowWait:      state_d = StateRowCheck;
      StateRowCheck:     state_d = (row_duplicate || row_free) ? StatePlan : StateRelocate;
      StateRelocate: begin
        if (reloc_read_last) begin
          state_d = StateRelocateWait;
        end
      end
      StateRelocateWait: state_d = StateRelocateLast;
      StateRelocateLast: state_d = StatePlan;
      StatePlan: begin
        if (info_valid_q) begin
          if (info_q.in_use || duplicate_q || !plan_found) begin
            finish = 1'b1;
            hold_clear = 1'b1;
            state_d = StateRespond;
            finish_status = info_q.in_use ? STATUS_INDEX_USED :
                duplicate_q ? STATUS_DUPLICATE : STATUS_TABLE_FULL;
          end else begin
            state_d = StateActWrite;
          end
        end
      end
      StateActWrite: begin
        if (search_update_act_grant) begin
          finish     = 1'b1;
          hold_clear = 1'b1;
          state_d    = StateRespond;
        end
      end
      StateDeleteIndex: begin
        if (info_valid_q) begin
          finish        = 1'b1;
          state_d       = StateRespond;
          finish_status = info_q.in_use ? STATUS_OK : STATUS_INDEX_FREE;
        end
      end
      StateRespond: begin
        if ((status_q == STATUS_OK) && (cmd_q.cmd != CMD_MASK)) begin
          state_d = StateDrain;
        end else begin
          state_d = StateIdle;
        end
      end
      StateDrain: begin
        if (!pre_update_headers && !search_update_epoch_busy[!epoch_q]) begin
          hold_set = 1'b1;
          state_d  = StateHoldWait;
        end
      end
      StateHoldWait: begin
        if (hold_count_q == HoldCountWidth'(HoldLead - 1)) begin
          state_d = StateStoreRead;
        end
      end
      StateStoreRead:    state_d = StateStoreWait;
      StateStoreWait:    state_d = StateStoreWrite;
      StateStoreWrite: begin
        if (cmd_q.cmd == CMD_DELETE) begin
          hold_clear = 1'b1;
          state_d    = StateDeleteAct;
        end else if (path_move) begin
          state_d = StateStoreRead;
        end else begin
          hold_clear = 1'b1;
          state_d    = StateFixRead;
        end
      end
      StateFixRead: begin
        if (fix_position_q == fix_count_q) begin
          state_d = StateGroup;
        end else begin
          state_d = StateFixData;
        end
      end
      StateFixData: begin
        if (act_return_q) begin
          state_d = StateFixWrite;
        end
      end
      StateFixWrite: begin
        if (!act_valid_q) begin
          state_d = StateFixRead;
        end
      end
      StateDeleteAct: begin
        if (!act_valid_q) begin
          state_d = StateGroup;
        end
      end
      StateGroup:        state_d = StateGroupWait;
      StateGroupWait: begin
        if (!search_update_group_busy) begin
          state_d = StateCommit;
        end
      end
      StateCommit: begin
        if (commit_ready) begin
          state_d = StateIdle;
        end
      end
      default:           state_d = StateIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= 1'b0;
      hold_count_q <= '0;
    end else begin
      if (hold_set) begin
        hold_q <= 1'b1;
      end else if (hold_clear) begin
        hold_q <= 1'b0;
      end
      if (state_q == StateHoldWait) begin
        hold_count_q <= hold_count_q + 1'b1;
      end else begin
        hold_count_q <= '0;
      end
    end
  end

  // RESPONSE AND UPDATE POINT
  assign update_point = (state_q == StateRespond) && (state_d == StateDrain);

  // The epoch toggles at the end of the update point, so a header accepted in that cycle
  // still samples the old epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      status_q <= STATUS_OK;
    end else begin
      done_q <= finish || cmd_reject;
      if (finish) begin
        status_q <= finish_status;
      end else if (cmd_reject) begin
        status_q <= STATUS_BUSY;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q       <= 1'b0;
      patch_valid_q <= 1'b0;
      generation_q  <= 1'b0;
      busy_q        <= 1'b0;
    end else begin
      if (update_point) begin
        epoch_q       <= !epoch_q;
        patch_valid_q <= 1'b1;
      end else if ((state_q == StateCommit) && (state_d == StateIdle)) begin
        patch_valid_q <= 1'b0;
      end
      if (hold_set && (state_q == StateDrain)) begin
        generation_q <= !generation_q;
      end
      if (finish && (finish_status == STATUS_OK) && (cmd_q.cmd != CMD_MASK) &&
          (state_q != StateIdle)) begin
        busy_q <= 1'b1;
      end else if ((state_q == StateCommit) && (state_d == StateIdle)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q        <= '0;
      update_cycles_q <= '0;
    end else begin
      if (finish) begin
        cycles_q <= '0;
      end else if (busy_q) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if ((state_q == StateCommit) && (state_d == StateIdle)) begin
        update_cycles_q <= cycles_q;
      end
    end
  end

  // OUTPUTS
  assign update_regs_done               = done_q;
  assign update_regs_status             = status_q;
  assign update_busy                    = busy_q;
  assign update_epoch                   = epoch_q;
  assign update_cycles                  = update_cycles_q;

  assign update_search_patch_valid      = patch_valid_q;
  assign update_cache_pending_valid     = patch_valid_q;
  assign update_cache_pending_insert    = (cmd_q.cmd == CMD_INSERT);
  assign update_cache_pending_value     = cmd_q.value;
  assign update_cache_pending_mask      = mask_q;
  assign update_cache_pending_index     = cmd_q.index;
  assign update_cache_scrub_start       = update_point;
  assign update_search_patch_insert     = (cmd_q.cmd == CMD_INSERT);
  assign update_search_patch_slot       = new_slot;
  assign update_search_hold             = hold_q;
  assign update_search_generation       = generation_q;
  assign update_search_mask_read        = (state_q == StateMaskRead);
  assign update_search_mask_read_group  = cmd_q.group;
  assign update_search_mask_write       = (state_q == StateMaskWrite);
  assign update_search_mask_write_group = cmd_q.group;
  assign update_search_mask_write_data  = cmd_q.value;

  assign update_search_group_valid      = (state_q == StateGroup);
  assign update_search_group_insert     = (cmd_q.cmd == CMD_INSERT);
  assign update_search_group_id         = (cmd_q.cmd == CMD_INSERT) ? cmd_q.group : delete_group_q;
  assign update_search_group_priority   = cmd_q.priority_level;

endmodule
