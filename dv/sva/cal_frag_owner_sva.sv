// Bound check that a write-back writes only into the allocation that took its tag.
module cal_frag_owner_sva
  import cal_pkg::*;
  import cal_frag_pkg::*;
#(
    parameter int unsigned ENTRIES     = FRAG_ENTRIES,
    parameter int unsigned INDEX_WIDTH = FRAG_INDEX_WIDTH
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           tag_issue,
    input logic [        INDEX_WIDTH-1:0] tag_index,
    input logic                           alloc,
    input logic [        INDEX_WIDTH-1:0] alloc_entry,
    input logic                           wb_valid,
    input logic [        INDEX_WIDTH-1:0] wb_tag_index,
    input logic                           wb_write,
    input logic [        INDEX_WIDTH-1:0] wb_index,
    input logic                           wb_pop,
    input logic [FRAG_WB_COUNT_WIDTH-1:0] wb_count,
    input logic                           flush,
    input logic                           parser_valid_s7,
    input logic [                    2:0] frag_valid_stages,
    input logic                           frag_empty
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ALLOCATION COUNT
  // Every allocation of an entry is counted at 64 bits, which never wraps in a test.
  longint unsigned                   count_q       [      ENTRIES];
  logic            [    ENTRIES-1:0] alloc_now;
  longint unsigned                   issue_count;

  // TAGS IN FLIGHT
  // A tag is in flight from the D cycle that issues it until the table takes its write-back.
  // A write-back in the issue cycle takes the new tag only when no earlier one is in flight.
  logic            [    ENTRIES-1:0] flight_q;
  longint unsigned                   flight_count_q[      ENTRIES];
  logic                              wb_old;
  logic                              wb_fresh;

  // WRITE-BACK QUEUE MIRROR
  logic            [INDEX_WIDTH-1:0] queue_index_q [FRAG_WB_DEPTH];
  longint unsigned                   queue_count_q [FRAG_WB_DEPTH];
  int unsigned                       queue_used_q;
  int unsigned                       queue_base;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      alloc_now[entry] = alloc && (alloc_entry == INDEX_WIDTH'(entry));
    end
  end

  assign issue_count = count_q[tag_index] + longint'(alloc_now[tag_index]);
  assign wb_old = flight_q[wb_tag_index];
  assign wb_fresh = !flight_q[wb_tag_index] && tag_issue && (tag_index == wb_tag_index);
  assign queue_base = queue_used_q - int'(wb_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        count_q[entry]        <= 0;
        flight_count_q[entry] <= 0;
      end
      flight_q     <= '0;
      queue_used_q <= 0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (alloc_now[entry]) begin
          count_q[entry] <= count_q[entry] + 1;
        end
      end

      if (wb_valid) begin
        flight_q[wb_tag_index] <= 1'b0;
      end
      if (tag_issue) begin
        flight_q[tag_index]       <= !(wb_valid && wb_fresh);
        flight_count_q[tag_index] <= issue_count;
      end

      for (int unsigned slot = 0; slot + 1 < FRAG_WB_DEPTH; slot++) begin
        if (wb_pop) begin
          queue_index_q[slot] <= queue_index_q[slot+1];
          queue_count_q[slot] <= queue_count_q[slot+1];
        end
      end
      if (wb_valid && (queue_base < FRAG_WB_DEPTH)) begin
        queue_index_q[queue_base] <= wb_tag_index;
        queue_count_q[queue_base] <= wb_fresh ? issue_count : flight_count_q[wb_tag_index];
      end
      queue_used_q <= queue_base + int'(wb_valid);
    end
  end

  // OWNER OF A WRITTEN RESULT
  frag_owner_write :
  assert property (wb_write |->
      (queue_used_q != 0) && (wb_index == queue_index_q[0])
      && (count_q[wb_index] == queue_count_q[0]) && !alloc_now[wb_index])
  else $error("%m: write-back written into an allocation other than the one that took its tag");

  frag_owner_one_tag :
  assert property (tag_issue |-> !flight_q[tag_index] || (wb_valid && (wb_tag_index == tag_index)))
  else $error("%m: tag issued for an entry that has a tag in flight");

  // NEIGHBOURS
  frag_owner_tag_issued :
  assert property (wb_valid |-> wb_old || wb_fresh)
  else $error("%m: write-back of a tag that is not in flight");

  frag_owner_flush_empty :
  assert property (flush |->
      !parser_valid_s7 && (frag_valid_stages == '0) && frag_empty && (flight_q == '0))
  else $error("%m: table flushed while not empty or with a tag out");

  frag_owner_queue :
  assert property (queue_used_q == int'(wb_count))
  else $error("%m: write-back queue count differs from the mirror");

endmodule

bind cal_frag_table cal_frag_owner_sva #(
    .ENTRIES(Entries)
) u_cal_frag_owner_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .tag_issue        (cache_frag_pop_d && frag_cache_tag_valid_d),
    .tag_index        (frag_cache_tag_d.index),
    .alloc            (decide_update_d.valid),
    .alloc_entry      (decide_entry_d),
    .wb_valid         (arb_frag_wb_valid),
    .wb_tag_index     (arb_frag_wb_tag.index),
    .wb_write         (wb_write),
    .wb_index         (wb_index),
    .wb_pop           (wb_pop),
    .wb_count         (wb_count_q),
    .flush            (hash_cache_flush),
    .parser_valid_s7  (parser_valid_s7),
    .frag_valid_stages(frag_valid_stages),
    .frag_empty       (frag_empty)
);
