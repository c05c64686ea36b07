// Rule store, action RAM and search context definitions of the rule search unit.
package cal_search_pkg;

  import cal_pkg::*;

  // SEARCH ENGINE
  localparam int unsigned SEARCH_CONTEXTS = 8;
  localparam int unsigned SEARCH_CONTEXT_WIDTH = 3;
  localparam int unsigned PROBE_INFLIGHT_WIDTH = 3;  // issue to apply is five stages
  localparam int unsigned GROUP_COUNT_WIDTH = RULE_INDEX_WIDTH + 1;
  localparam int unsigned SEARCH_COUNT_WIDTH = MISS_ID_WIDTH + 1;
  localparam int unsigned ACT_STARVE_CYCLES = 16;

  // STORE HASH
  // Fixed Toeplitz key of the rule store hash. It is internal and never visible to software.
  localparam int unsigned STORE_HASH_INPUT_WIDTH = KEY_WIDTH + GROUP_WIDTH;
  localparam int unsigned STORE_HASH_KEY_WIDTH = 384;
  localparam logic [STORE_HASH_KEY_WIDTH-1:0] STORE_HASH_KEY = {
    128'hcb7a562e0cbae7fc9d7e7f3c9765b801,
    128'hd711b0b712fe667455fbd7cb26e26686,
    128'h596e32b60a16a66b1f0cde9f9273af71
  };

  // RELOCATION TREE
  // Node 0 is the bank A row of the new rule and node 1 its bank B row. The resident in slot s
  // of node n has its other row in node 2n+2+s, which sits in the other bank.
  localparam int unsigned RELOC_NODES = 14;
  localparam int unsigned RELOC_NODE_WIDTH = 4;
  localparam int unsigned RELOC_PARENTS = 6;  // nodes with children
  localparam int unsigned RELOC_LEVEL3_FIRST = 6;
  localparam logic [RELOC_NODES-1:0] RELOC_NODE_BANK = 14'b11_1100_0000_1110;
  localparam int unsigned RELOC_STEPS = 3;  // at most two moves and the new rule

  // A slot keeps the high bits of its rule's row in the other bank, so the relocation search
  // hashes only the low bits of a resident again. Two slots of 370 bits fill 740 of the 741
  // bits of a row of 2048 x 39 macros, so the kept bits cost no macro.
  localparam int unsigned STORE_OTHER_KEPT_WIDTH = 9;
  localparam int unsigned STORE_OTHER_HASHED_WIDTH = STORE_ROW_WIDTH - STORE_OTHER_KEPT_WIDTH;

  // RANK HELPERS
  // Lowest set bit of a group vector as {found, index}, by a balanced tree.
  function automatic logic [GROUP_WIDTH:0] first_one(logic [NUM_GROUPS-1:0] bits);
    logic [7:0]      found_2;
    logic [7:0][0:0] index_2;
    logic [3:0]      found_4;
    logic [3:0][1:0] index_4;
    logic [1:0]      found_8;
    logic [1:0][2:0] index_8;
    for (int unsigned pair = 0; pair < 8; pair++) begin
      found_2[pair] = bits[2*pair] || bits[2*pair+1];
      index_2[pair] = !bits[2*pair];
    end
    for (int unsigned pair = 0; pair < 4; pair++) begin
      found_4[pair] = found_2[2*pair] || found_2[2*pair+1];
      index_4[pair] = found_2[2*pair] ? {1'b0, index_2[2*pair]} : {1'b1, index_2[2*pair+1]};
    end
    for (int unsigned pair = 0; pair < 2; pair++) begin
      found_8[pair] = found_4[2*pair] || found_4[2*pair+1];
      index_8[pair] = found_4[2*pair] ? {1'b0, index_4[2*pair]} : {1'b1, index_4[2*pair+1]};
    end
    return {found_8[0] || found_8[1], found_8[0] ? {1'b0, index_8[0]} : {1'b1, index_8[1]}};
  endfunction

  // A group vector in rank order after one group moves from rank `from` to rank `to`
  function automatic logic [NUM_GROUPS-1:0] move_rank(
      logic [NUM_GROUPS-1:0] bits, logic [GROUP_WIDTH-1:0] from, logic [GROUP_WIDTH-1:0] to);
    logic [NUM_GROUPS-1:0] removed;
    logic [NUM_GROUPS-1:0] moved;
    for (int unsigned rank = 0; rank < NUM_GROUPS - 1; rank++) begin
      removed[rank] = (GROUP_WIDTH'(rank) >= from) ? bits[rank+1] : bits[rank];
    end
    removed[NUM_GROUPS-1] = bits[NUM_GROUPS-1];
    moved[0] = (to == '0) ? bits[from] : removed[0];
    for (int unsigned rank = 1; rank < NUM_GROUPS; rank++) begin
      if (GROUP_WIDTH'(rank) < to) begin
        moved[rank] = removed[rank];
      end else if (GROUP_WIDTH'(rank) == to) begin
        moved[rank] = bits[from];
      end else begin
        moved[rank] = removed[rank-1];
      end
    end
    return moved;
  endfunction

  // STORE LAYOUT
  typedef struct packed {
    logic                              valid;
    cal_key_t                          value;           // masked by the group mask
    logic [GROUP_WIDTH-1:0]            group;
    logic [PRIORITY_WIDTH-1:0]         priority_level;
    logic [RULE_INDEX_WIDTH-1:0]       index;
    logic [STORE_OTHER_KEPT_WIDTH-1:0] other_row;       // high bits of the row in the other bank
  } cal_store_slot_t;

  typedef cal_store_slot_t [STORE_SLOTS-1:0] cal_store_row_t;

  typedef struct packed {
    logic                       bank;
    logic [STORE_ROW_WIDTH-1:0] row;
    logic                       slot;
  } cal_store_loc_t;

  typedef struct packed {
    logic                    in_use;
    logic [ACTION_WIDTH-1:0] action;
    cal_store_loc_t          loc;
  } cal_act_entry_t;

endpackage
