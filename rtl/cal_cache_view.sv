// S8 of the flow cache: way RAM read, key compare and the overlay of unwritten installs.
module cal_cache_view
  import cal_pkg::*;
  import cal_cache_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          pipe_hold,
    input  logic                                          parser_valid_s7,
    // Only the key and the exception code are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  cal_parse_t                                    parser_result_s7,
    // verilator lint_on UNUSEDSIGNAL
    input  cal_sideband_t                                 parser_sideband_s7,
    input  logic                [    CACHE_SET_WIDTH-1:0] hash_cache_set_s7,
    input  cal_key_t                                      update_cache_pending_value,
    input  cal_key_t                                      update_cache_pending_mask,
    // way RAM read
    output logic                                          view_lookup_read,
    output logic                [    CACHE_SET_WIDTH-1:0] view_lookup_set,
    input  cal_key_t            [         CACHE_WAYS-1:0] ways_lookup_key,
    input  cal_cache_word_t     [         CACHE_WAYS-1:0] ways_lookup_word,
    // installs the read cannot see
    input  logic                [      INSTALL_SLOTS-1:0] maint_buffer_valid,
    input  cal_cache_install_t  [      INSTALL_SLOTS-1:0] maint_buffer_entry,
    input  logic                [INSTALL_INDEX_WIDTH-1:0] maint_buffer_head,
    input  logic                                          decide_install_d,
    input  cal_cache_install_t                            decide_install_entry_d,
    input  logic                                          maint_fill_write,
    input  cal_cache_fill_t                               maint_fill_entry,
    // S8 header and its current view of the set
    output logic                                          view_valid_s8,
    output cal_cache_header_t                             view_header_s8,
    output cal_cache_set_view_t                           view_set_s8,
    output logic                                          view_head_same_key_s8
);

  logic                                                             fresh_q;
  cal_cache_set_view_t                                              capture_q;
  cal_cache_set_view_t                                              read_view;
  logic                                                             stage_enable;
  logic                                                             head_same_key;

  // Buffered installs by slot
  logic                [INSTALL_SLOTS-1:0]                          slot_here;
  logic                [INSTALL_SLOTS-1:0]                          slot_match;
  logic                [INSTALL_SLOTS-1:0][    CACHE_WAY_WIDTH-1:0] slot_way;
  logic                [INSTALL_SLOTS-1:0][      MISS_ID_WIDTH-1:0] slot_owner;
  logic                [INSTALL_SLOTS-1:0][INSTALL_INDEX_WIDTH-1:0] rank_slot;  // oldest first

  assign stage_enable = !pipe_hold;
  assign view_lookup_read = stage_enable && parser_valid_s7
      && (parser_result_s7.exception == EXC_NONE);
  assign view_lookup_set = hash_cache_set_s7;

  // S8 REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_valid_s8 <= 1'b0;
    end else if (stage_enable) begin
      view_valid_s8 <= parser_valid_s7;
    end
  end

  // A header accepted after the update point sees a pending rule that no longer changes, so
  // the rule compare is done here, off the decision path.
  always_ff @(posedge clk) begin
    if (stage_enable) begin
      view_header_s8.key <= parser_result_s7.key;
      view_header_s8.set <= hash_cache_set_s7;
      view_header_s8.exception <= parser_result_s7.exception;
      view_header_s8.sideband <= parser_sideband_s7;
      view_header_s8.rule_match <= (parser_result_s7.key & update_cache_pending_mask)
          == update_cache_pending_value;
    end
  end

  // RAM data is valid only in the cycle after the read, so the view is kept in the capture
  // register while S8 holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= view_lookup_read;
    end
  end

  // Compare the read keys
  always_comb begin
    for (int unsigned way = 0; way < CACHE_WAYS; way++) begin
      read_view[way].match = ways_lookup_key[way] == view_header_s8.key;
      read_view[way].word  = ways_lookup_word[way];
    end
  end

  // OVERLAY

  // Decided install against the S8 key
  assign head_same_key = decide_install_entry_d.key == view_header_s8.key;
  assign view_head_same_key_s8 = head_same_key;

  // Buffered installs against the S8 key
  always_comb begin
    for (int unsigned slot = 0; slot < INSTALL_SLOTS; slot++) begin
      slot_here[slot] = maint_buffer_valid[slot]
          && (maint_buffer_entry[slot].set == view_header_s8.set);
      slot_match[slot] = maint_buffer_entry[slot].key == view_header_s8.key;
      slot_way[slot] = maint_buffer_entry[slot].way;
      slot_owner[slot] = maint_buffer_entry[slot].owner;
    end
    for (int unsigned rank = 0; rank < INSTALL_SLOTS; rank++) begin
      rank_slot[rank] = maint_buffer_head + INSTALL_INDEX_WIDTH'(rank);
    end
  end

  // Buffered installs were not written when the set was read. They are applied oldest first,
  // so the latest install of a way wins, then the install decided in this cycle. A fill
  // landing now refreshes its way, which never holds a buffered install.
  always_comb begin
    view_set_s8 = fresh_q ? read_view : capture_q;
    if (fresh_q) begin
      for (int unsigned rank = 0; rank < INSTALL_SLOTS; rank++) begin
        if (slot_here[rank_slot[rank]]) begin
          view_set_s8[slot_way[rank_slot[rank]]].match = slot_match[rank_slot[rank]];
          view_set_s8[slot_way[rank_slot[rank]]].word = '0;
          view_set_s8[slot_way[rank_slot[rank]]].word.owner = slot_owner[rank_slot[rank]];
        end
      end
    end
    if (decide_install_d && (decide_install_entry_d.set == view_header_s8.set)) begin
      view_set_s8[decide_install_entry_d.way].match = head_same_key;
      view_set_s8[decide_install_entry_d.way].word = '0;
      view_set_s8[decide_install_entry_d.way].word.owner = decide_install_entry_d.owner;
    end
    if (maint_fill_write && (maint_fill_entry.set == view_header_s8.set)) begin
      view_set_s8[maint_fill_entry.way].word = maint_fill_entry.word;
    end
  end

  always_ff @(posedge clk) begin
    if (view_valid_s8) begin
      capture_q <= view_set_s8;
    end
  end

endmodule
