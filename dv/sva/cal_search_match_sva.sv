// Match checks of the probe data path.
module cal_search_match_sva
  import cal_pkg::*;
  import cal_search_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             p2_valid_q,
    input logic           [GROUP_WIDTH-1:0] p2_group_q,
    input cal_key_t                         p2_value_q,
    input cal_store_row_t [STORE_BANKS-1:0] bank_rdata
);

  logic match_conflict;

  // Two matching slots in one probe must hold the same rule, as a moved rule does for a while
  always_comb begin
    logic                        seen;
    logic [RULE_INDEX_WIDTH-1:0] seen_index;
    seen = 1'b0;
    seen_index = '0;
    match_conflict = 1'b0;
    for (int unsigned bank = 0; bank < STORE_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < STORE_SLOTS; slot++) begin
        if (bank_rdata[bank][slot].valid && (bank_rdata[bank][slot].group == p2_group_q) &&
            (bank_rdata[bank][slot].value == p2_value_q)) begin
          if (seen && (seen_index != bank_rdata[bank][slot].index)) begin
            match_conflict = 1'b1;
          end
          seen = 1'b1;
          seen_index = bank_rdata[bank][slot].index;
        end
      end
    end
  end

  probe_single_rule_match :
  assert property (@(posedge clk) disable iff (!rst_n) p2_valid_q |-> !match_conflict)
  else $error("%m: two different rules of one group match a key");

endmodule

bind cal_search_match cal_search_match_sva u_cal_search_match_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .p2_valid_q(p2_valid_q),
    .p2_group_q(p2_group_q),
    .p2_value_q(p2_value_q),
    .bank_rdata(bank_rdata)
);
