// Key and state RAMs of the fragment table.
module cal_frag_banks
  import cal_pkg::*;
  import cal_frag_pkg::*;
#(
    parameter  int unsigned Sets       = FRAG_SETS,
    localparam int unsigned SetWidth   = $clog2(Sets),
    localparam int unsigned IndexWidth = SetWidth + FRAG_WAY_WIDTH
) (
    input  logic                                   clk,
    // key read of the set at S7, or of the sweep set when S7 does not read
    input  logic                                   lookup_read,
    input  logic            [  FRAG_SET_WIDTH-1:0] lookup_set,
    input  logic                                   sweep_read,
    input  logic            [  FRAG_SET_WIDTH-1:0] sweep_set,
    output cal_frag_entry_t [       FRAG_WAYS-1:0] banks_entry,
    // key write of an allocation at D
    input  logic                                   decide_alloc_d,
    input  logic            [FRAG_INDEX_WIDTH-1:0] decide_entry_d,
    input  cal_frag_entry_t                        decide_entry_word_d,
    // state of the next D head, and the state written at D
    input  logic                                   state_read,
    input  logic            [FRAG_INDEX_WIDTH-1:0] state_read_entry,
    output cal_frag_state_t                        banks_state,
    input  logic                                   decide_state_write_d,
    input  cal_frag_state_t                        decide_state_d
);

  // KEY RAMS
  // One register file per way, so that a lookup reads the four keys of its set at once while
  // an allocation writes through the other port.
  logic [SetWidth-1:0] key_read_set;

  assign key_read_set = lookup_read ? lookup_set[SetWidth-1:0] : sweep_set[SetWidth-1:0];

  for (genvar way = 0; way < FRAG_WAYS; way++) begin : g_way
    cal_regfile #(
        .DEPTH(Sets),
        .WIDTH(FRAG_ENTRY_WIDTH)
    ) u_key_ram (
        .clk  (clk),
        .we   (decide_alloc_d && (decide_entry_d[FRAG_WAY_WIDTH-1:0] == FRAG_WAY_WIDTH'(way))),
        .waddr(decide_entry_d[IndexWidth-1:FRAG_WAY_WIDTH]),
        .wdata(decide_entry_word_d),
        .re   (lookup_read || sweep_read),
        .raddr(key_read_set),
        .rdata(banks_entry[way])
    );
  end

  // STATE RAM
  cal_regfile #(
      .DEPTH(Sets * FRAG_WAYS),
      .WIDTH(FRAG_STATE_WIDTH)
  ) u_state_ram (
      .clk  (clk),
      .we   (decide_state_write_d),
      .waddr(decide_entry_d[IndexWidth-1:0]),
      .wdata(decide_state_d),
      .re   (state_read),
      .raddr(state_read_entry[IndexWidth-1:0]),
      .rdata(banks_state)
  );

endmodule
