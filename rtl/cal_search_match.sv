// Probe data path: masked key, store row hash, bank compare and the registered probe result.
module cal_search_match
  import cal_pkg::*;
  import cal_search_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // pending rule of the update in flight, for the contexts that see it
    input  logic                                       patch_insert,
    // The kept other-row bits of the pending rule are for the relocation search only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cal_store_slot_t                            patch_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [     SEARCH_CONTEXTS-1:0] ctx_patched,
    // probe issue
    input  logic                                       issue_valid,
    input  logic            [SEARCH_CONTEXT_WIDTH-1:0] issue_ctx,
    input  logic            [         GROUP_WIDTH-1:0] issue_group,
    // key and mask register file read data
    input  cal_key_t                                   key_rdata,
    input  cal_key_t                                   mask_rdata,
    // rule store banks
    output logic                                       bank_read,
    output logic            [     STORE_ROW_WIDTH-1:0] bank_row_a,
    output logic            [     STORE_ROW_WIDTH-1:0] bank_row_b,
    input  cal_store_row_t  [         STORE_BANKS-1:0] bank_rdata,
    // probe result
    output logic                                       result_valid,
    output logic            [SEARCH_CONTEXT_WIDTH-1:0] result_ctx,
    output logic                                       result_hit,
    output logic            [      PRIORITY_WIDTH-1:0] result_priority,
    output logic            [    RULE_INDEX_WIDTH-1:0] result_index
);

  // PROBE PIPELINE
  logic p0_valid_q;
  logic [SEARCH_CONTEXT_WIDTH-1:0] p0_ctx_q;
  logic [GROUP_WIDTH-1:0] p0_group_q;
  cal_key_t p0_value;
  logic [STORE_ROW_WIDTH-1:0] p0_row_a;
  logic [STORE_ROW_WIDTH-1:0] p0_row_b;

  logic p1_valid_q;
  logic [SEARCH_CONTEXT_WIDTH-1:0] p1_ctx_q;
  logic [GROUP_WIDTH-1:0] p1_group_q;
  cal_key_t p1_value_q;
  logic [STORE_ROW_WIDTH-1:0] p1_row_a_q;
  logic [STORE_ROW_WIDTH-1:0] p1_row_b_q;

  logic p2_valid_q;
  logic [SEARCH_CONTEXT_WIDTH-1:0] p2_ctx_q;
  logic [GROUP_WIDTH-1:0] p2_group_q;
  cal_key_t p2_value_q;

  logic p2_hit;
  logic [PRIORITY_WIDTH-1:0] p2_priority;
  logic [RULE_INDEX_WIDTH-1:0] p2_index;

  logic p3_valid_q;
  logic [SEARCH_CONTEXT_WIDTH-1:0] p3_ctx_q;
  logic p3_hit_q;
  logic [PRIORITY_WIDTH-1:0] p3_priority_q;
  logic [RULE_INDEX_WIDTH-1:0] p3_index_q;

  // ISSUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= issue_valid;
      p1_valid_q <= p0_valid_q;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      p0_ctx_q   <= issue_ctx;
      p0_group_q <= issue_group;
    end
  end

  // MASK AND HASH
  assign p0_value = key_rdata & mask_rdata;

  cal_search_hash u_hash (
      .value(p0_value),
      .group(p0_group_q),
      .row_a(p0_row_a),
      .row_b(p0_row_b)
  );

  always_ff @(posedge clk) begin
    if (p0_valid_q) begin
      p1_ctx_q   <= p0_ctx_q;
      p1_group_q <= p0_group_q;
      p1_value_q <= p0_value;
      p1_row_a_q <= p0_row_a;
      p1_row_b_q <= p0_row_b;
    end
  end

  // BANK READ
  assign bank_read  = p1_valid_q;
  assign bank_row_a = p1_row_a_q;
  assign bank_row_b = p1_row_b_q;

  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_ctx_q   <= p1_ctx_q;
      p2_group_q <= p1_group_q;
      p2_value_q <= p1_value_q;
    end
  end

  // COMPARE
  // Duplicates are refused, so at most one rule of a group matches. A rule being moved can
  // show in both rows for a while, and then both copies are the same rule. The pending rule
  // of an insert is one more candidate, and the rule of a pending delete is skipped, for
  // searches requested after the update point.
  always_comb begin
    logic patched;
    patched     = ctx_patched[p2_ctx_q];
    p2_hit      = 1'b0;
    p2_priority = '0;
    p2_index    = '0;
    for (int unsigned bank = 0; bank < STORE_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < STORE_SLOTS; slot++) begin
        if (bank_rdata[bank][slot].valid && (bank_rdata[bank][slot].group == p2_group_q) &&
            (bank_rdata[bank][slot].value == p2_value_q) &&
            !(patched && !patch_insert && (bank_rdata[bank][slot].index == patch_slot.index))) begin
          p2_hit      = 1'b1;
          p2_priority = bank_rdata[bank][slot].priority_level;
          p2_index    = bank_rdata[bank][slot].index;
        end
      end
    end
    if (patched && patch_insert && patch_slot.valid && (patch_slot.group == p2_group_q) &&
        (patch_slot.value == p2_value_q)) begin
      p2_hit      = 1'b1;
      p2_priority = patch_slot.priority_level;
      p2_index    = patch_slot.index;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_ctx_q      <= p2_ctx_q;
      p3_hit_q      <= p2_hit;
      p3_priority_q <= p2_priority;
      p3_index_q    <= p2_index;
    end
  end

  // PROBE RESULT
  assign result_valid    = p3_valid_q;
  assign result_ctx      = p3_ctx_q;
  assign result_hit      = p3_hit_q;
  assign result_priority = p3_priority_q;
  assign result_index    = p3_index_q;

endmodule
