// Rule search unit: rule store banks, mask groups, action RAM, miss keys and the probe engine.
module cal_rule_search
  import cal_pkg::*;
  import cal_search_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // search requests from the decision stage
    input logic cache_search_req_valid_d,
    input logic [MISS_ID_WIDTH-1:0] cache_search_req_entry_d,
    input cal_key_t cache_search_req_key_d,
    input logic cache_search_req_epoch_d,
    // search results to the miss tracker
    output logic search_tracker_resp_valid,
    output logic [MISS_ID_WIDTH-1:0] search_tracker_resp_entry,
    output cal_rule_ref_t search_tracker_resp_result,
    output logic [ACTION_WIDTH-1:0] search_tracker_resp_action,
    // action RAM read of a hit
    input logic cache_search_act_read_d,
    input logic [RULE_INDEX_WIDTH-1:0] cache_search_act_index_d,
    output logic [ACTION_WIDTH-1:0] search_arb_act_data,
    output logic search_cache_act_starve,
    // status and events
    output logic search_init_done,
    output logic search_idle,
    output logic search_event_search,
    output logic search_event_probe,
    // update controller
    input logic update_epoch,
    input logic update_search_patch_valid,
    input logic update_search_patch_insert,
    input cal_store_slot_t update_search_patch_slot,
    input logic update_search_hold,
    input logic update_search_generation,
    input logic update_search_mask_read,
    input logic [GROUP_WIDTH-1:0] update_search_mask_read_group,
    input logic update_search_mask_write,
    input logic [GROUP_WIDTH-1:0] update_search_mask_write_group,
    input cal_key_t update_search_mask_write_data,
    input logic [STORE_BANKS-1:0] update_search_bank_enable,
    input logic [STORE_BANKS-1:0] update_search_bank_write,
    input logic [STORE_BANKS-1:0][STORE_ROW_WIDTH-1:0] update_search_bank_row,
    input cal_store_row_t [STORE_BANKS-1:0] update_search_bank_wdata,
    input logic update_search_act_valid,
    input logic update_search_act_write,
    input logic [RULE_INDEX_WIDTH-1:0] update_search_act_index,
    input cal_act_entry_t update_search_act_wdata,
    input logic update_search_group_valid,
    input logic update_search_group_insert,
    input logic [GROUP_WIDTH-1:0] update_search_group_id,
    input logic [PRIORITY_WIDTH-1:0] update_search_group_priority,
    output cal_key_t search_update_mask_rdata,
    output cal_store_row_t [STORE_BANKS-1:0] search_update_bank_rdata,
    output logic search_update_act_grant,
    output cal_act_entry_t search_update_act_rdata,
    output logic [NUM_GROUPS-1:0] search_update_group_nonempty,
    output logic search_update_group_busy,
    output logic [1:0] search_update_epoch_busy,
    output logic [1:0] search_update_generation_busy
);

  localparam int unsigned StoreRowBits = $bits(cal_store_row_t);
  localparam int unsigned ActEntryBits = $bits(cal_act_entry_t);
  localparam int unsigned StarveCountWidth = $clog2(ACT_STARVE_CYCLES);

  // INIT SWEEP
  logic                                                       init_active_q;
  logic           [RULE_INDEX_WIDTH-1:0]                      init_index_q;
  logic                                                       init_store_row;
  logic                                                       init_mask_row;

  // GROUP TABLE
  logic           [      NUM_GROUPS-1:0][    GROUP_WIDTH-1:0] group_order;
  logic           [      NUM_GROUPS-1:0][    GROUP_WIDTH-1:0] group_rank;
  logic           [      NUM_GROUPS-1:0][ PRIORITY_WIDTH-1:0] group_ranked_bound;
  logic           [      NUM_GROUPS-1:0]                      group_nonempty;
  logic           [      NUM_GROUPS-1:0]                      group_ranked_nonempty;
  logic                                                       group_move;
  logic           [     GROUP_WIDTH-1:0]                      group_move_from;
  logic           [     GROUP_WIDTH-1:0]                      group_move_to;

  // PROBE ENGINE
  logic                                                       probe_key_read;
  logic           [   MISS_ID_WIDTH-1:0]                      probe_key_entry;
  logic                                                       probe_mask_read;
  logic           [     GROUP_WIDTH-1:0]                      probe_mask_group;
  logic                                                       probe_bank_read;
  logic           [ STORE_ROW_WIDTH-1:0]                      probe_row_a;
  logic           [ STORE_ROW_WIDTH-1:0]                      probe_row_b;
  logic                                                       probe_act_request;
  logic           [RULE_INDEX_WIDTH-1:0]                      probe_act_index;
  logic                                                       probe_act_grant;
  cal_key_t                                                   key_rdata;
  cal_key_t                                                   mask_rdata;

  // RAM PORTS
  logic           [     STORE_BANKS-1:0]                      bank_enable;
  logic           [     STORE_BANKS-1:0]                      bank_write;
  logic           [     STORE_BANKS-1:0][STORE_ROW_WIDTH-1:0] bank_addr;
  logic           [     STORE_BANKS-1:0][   StoreRowBits-1:0] bank_wdata;
  logic           [     STORE_BANKS-1:0][   StoreRowBits-1:0] bank_rdata;
  cal_store_row_t [     STORE_BANKS-1:0]                      bank_rows;
  logic           [     STORE_BANKS-1:0]                      update_read_q;
  cal_store_row_t [     STORE_BANKS-1:0]                      update_rows_q;
  logic                                                       update_mask_read_q;
  cal_key_t                                                   update_mask_q;
  logic                                                       update_act_read_q;
  cal_act_entry_t                                             update_act_q;
  logic                                                       act_enable;
  logic                                                       act_write;
  logic           [RULE_INDEX_WIDTH-1:0]                      act_addr;
  cal_act_entry_t                                             act_wdata;
  logic           [    ActEntryBits-1:0]                      act_rdata;
  cal_act_entry_t                                             act_entry;
  logic                                                       act_free;
  logic                                                       mask_write;
  logic           [     GROUP_WIDTH-1:0]                      mask_write_group;
  cal_key_t                                                   mask_write_data;
  logic                                                       mask_read;
  logic           [     GROUP_WIDTH-1:0]                      mask_read_group;
  logic           [StarveCountWidth-1:0]                      starve_count_q;
  logic                                                       starve_q;

  if ($bits(cal_act_entry_t) != ACTION_RAM_WIDTH) begin : g_act_width_check
    $error("action RAM entry is %0d bits, expected %0d", $bits(cal_act_entry_t), ACTION_RAM_WIDTH);
  end

  // INIT SWEEP
  // Every action RAM row, store row and mask is cleared once after reset. Masks reset to zero,
  // which matches every key.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == RULE_INDEX_WIDTH'(NUM_RULES - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_store_row   = init_active_q && (init_index_q < RULE_INDEX_WIDTH'(STORE_ROWS));
  assign init_mask_row    = init_active_q && (init_index_q < RULE_INDEX_WIDTH'(NUM_GROUPS));
  assign search_init_done = !init_active_q;

  // GROUP TABLE
  cal_search_groups u_groups (
      .clk                  (clk),
      .rst_n                (rst_n),
      .update_group_valid   (update_search_group_valid),
      .update_group_insert  (update_search_group_insert),
      .update_group_id      (update_search_group_id),
      .update_group_priority(update_search_group_priority),
      .group_order          (group_order),
      .group_rank           (group_rank),
      .group_ranked_bound   (group_ranked_bound),
      .group_nonempty       (group_nonempty),
      .group_ranked_nonempty(group_ranked_nonempty),
      .group_move           (group_move),
      .group_move_from      (group_move_from),
      .group_move_to        (group_move_to),
      .group_busy           (search_update_group_busy)
  );

  assign search_update_group_nonempty = group_nonempty;

  // PROBE ENGINE
  cal_search_probe u_probe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .patch_valid          (update_search_patch_valid),
      .patch_insert         (update_search_patch_insert),
      .patch_slot           (update_search_patch_slot),
      .current_epoch        (update_epoch),
      .req_valid            (cache_search_req_valid_d),
      .req_entry            (cache_search_req_entry_d),
      .req_epoch            (cache_search_req_epoch_d),
      .req_generation       (update_search_generation),
      .group_order          (group_order),
      .group_rank           (group_rank),
      .group_ranked_bound   (group_ranked_bound),
      .group_ranked_nonempty(group_ranked_nonempty),
      .group_move           (group_move),
      .group_move_from      (group_move_from),
      .group_move_to        (group_move_to),
      .issue_hold           (update_search_hold || init_active_q),
      .key_read             (probe_key_read),
      .key_read_entry       (probe_key_entry),
      .key_rdata            (key_rdata),
      .mask_read            (probe_mask_read),
      .mask_read_group      (probe_mask_group),
      .mask_rdata           (mask_rdata),
      .bank_read            (probe_bank_read),
      .bank_row_a           (probe_row_a),
      .bank_row_b           (probe_row_b),
      .bank_rdata           (bank_rows),
      .act_request          (probe_act_request),
      .act_index            (probe_act_index),
      .act_grant            (probe_act_grant),
      .act_action           (act_entry.action),
      .resp_valid           (search_tracker_resp_valid),
      .resp_entry           (search_tracker_resp_entry),
      .resp_result          (search_tracker_resp_result),
      .resp_action          (search_tracker_resp_action),
      .event_probe          (search_event_probe),
      .idle                 (search_idle),
      .epoch_busy           (search_update_epoch_busy),
      .generation_busy      (search_update_generation_busy)
  );

  assign search_event_search = cache_search_req_valid_d;

  // MISS KEYS
  cal_regfile #(
      .DEPTH(MISS_ENTRIES),
      .WIDTH(KEY_WIDTH)
  ) u_key_regfile (
      .clk  (clk),
      .we   (cache_search_req_valid_d),
      .waddr(cache_search_req_entry_d),
      .wdata(cache_search_req_key_d),
      .re   (probe_key_read),
      .raddr(probe_key_entry),
      .rdata(key_rdata)
  );

  // GROUP MASKS
  always_comb begin
    if (init_active_q) begin
      mask_write       = init_mask_row;
      mask_write_group = init_index_q[GROUP_WIDTH-1:0];
      mask_write_data  = '0;
    end else begin
      mask_write       = update_search_mask_write;
      mask_write_group = update_search_mask_write_group;
      mask_write_data  = update_search_mask_write_data;
    end
  end

  assign mask_read = update_search_mask_read || probe_mask_read;
  assign mask_read_group = update_search_mask_read ? update_search_mask_read_group :
      probe_mask_group;

  cal_regfile #(
      .DEPTH(NUM_GROUPS),
      .WIDTH(KEY_WIDTH)
  ) u_mask_regfile (
      .clk  (clk),
      .we   (mask_write),
      .waddr(mask_write_group),
      .wdata(mask_write_data),
      .re   (mask_read),
      .raddr(mask_read_group),
      .rdata(mask_rdata)
  );

  // The update controller takes the mask from a register, as it takes the store rows below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_mask_read_q <= 1'b0;
    end else begin
      update_mask_read_q <= update_search_mask_read;
    end
  end

  always_ff @(posedge clk) begin
    if (update_mask_read_q) begin
      update_mask_q <= mask_rdata;
    end
  end

  assign search_update_mask_rdata = update_mask_q;

  // RULE STORE BANKS
  // The update controller raises its hold two cycles before it drives a bank, so no probe
  // issued earlier still needs the bank in that cycle.
  always_comb begin
    for (int unsigned bank = 0; bank < STORE_BANKS; bank++) begin
      if (init_store_row) begin
        bank_enable[bank] = 1'b1;
        bank_write[bank]  = 1'b1;
        bank_addr[bank]   = init_index_q[STORE_ROW_WIDTH-1:0];
        bank_wdata[bank]  = '0;
      end else if (update_search_bank_enable[bank]) begin
        bank_enable[bank] = 1'b1;
        bank_write[bank]  = update_search_bank_write[bank];
        bank_addr[bank]   = update_search_bank_row[bank];
        bank_wdata[bank]  = update_search_bank_wdata[bank];
      end else begin
        bank_enable[bank] = probe_bank_read;
        bank_write[bank]  = 1'b0;
        bank_addr[bank]   = (bank == 0) ? probe_row_a : probe_row_b;
        bank_wdata[bank]  = '0;
      end
    end
  end

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_bank
    cal_sram_sp #(
        .DEPTH(STORE_ROWS),
        .WIDTH(StoreRowBits)
    ) u_store_bank (
        .clk  (clk),
        .en   (bank_enable[bank]),
        .we   (bank_write[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );

    assign bank_rows[bank] = cal_store_row_t'(bank_rdata[bank]);
  end

  // UPDATE READ REGISTER
  // Rows read by the update controller are registered before they leave the unit, because the
  // macros sit too far from the port for their read data to reach a neighbour in the cycle.
  // The probes take the macro outputs directly.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_read_q <= '0;
    end else begin
      update_read_q <= update_search_bank_enable & ~update_search_bank_write;
    end
  end

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_update_rows
    always_ff @(posedge clk) begin
      if (update_read_q[bank]) begin
        update_rows_q[bank] <= bank_rows[bank];
      end
    end
  end

  assign search_update_bank_rdata = update_rows_q;

  // ACTION RAM
  // The hit read of the decision stage always wins. The update controller comes next and
  // search completions take what is left.
  assign act_free                 = !init_active_q && !cache_search_act_read_d;
  assign search_update_act_grant  = update_search_act_valid && act_free;
  assign probe_act_grant          = probe_act_request && act_free && !update_search_act_valid;

  always_comb begin
    act_enable = 1'b1;
    act_write  = 1'b0;
    act_addr   = probe_act_index;
    act_wdata  = '0;
    if (init_active_q) begin
      act_write = 1'b1;
      act_addr  = init_index_q;
    end else if (cache_search_act_read_d) begin
      act_addr = cache_search_act_index_d;
    end else if (update_search_act_valid) begin
      act_write = update_search_act_write;
      act_addr  = update_search_act_index;
      act_wdata = update_search_act_wdata;
    end else begin
      act_enable = probe_act_request;
    end
  end

  cal_sram_sp #(
      .DEPTH(NUM_RULES),
      .WIDTH(ActEntryBits)
  ) u_act_ram (
      .clk  (clk),
      .en   (act_enable),
      .we   (act_write),
      .addr (act_addr),
      .wdata(act_wdata),
      .rdata(act_rdata)
  );

  assign act_entry           = cal_act_entry_t'(act_rdata);
  assign search_arb_act_data = act_entry.action;

  // The hit read feeds the result port register in cycle 11, so only the update controller's
  // reads go through a register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_act_read_q <= 1'b0;
    end else begin
      update_act_read_q <= search_update_act_grant && !update_search_act_write;
    end
  end

  always_ff @(posedge clk) begin
    if (update_act_read_q) begin
      update_act_q <= act_entry;
    end
  end

  assign search_update_act_rdata = update_act_q;

  // STARVE
  // A completion that has waited for the action RAM too long, or any waiting update access,
  // asks the decision stage for a free cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_count_q <= '0;
      starve_q       <= 1'b0;
    end else begin
      if (probe_act_request && !probe_act_grant) begin
        if (starve_count_q != '1) begin
          starve_count_q <= starve_count_q + 1'b1;
        end
      end else begin
        starve_count_q <= '0;
      end
      starve_q <= (probe_act_request && !probe_act_grant && (starve_count_q == '1)) ||
          (update_search_act_valid && !search_update_act_grant);
    end
  end

  assign search_cache_act_starve = starve_q;

endmodule
