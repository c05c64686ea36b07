// Types shared by the flow cache submodules and the result arbiter.
package cal_cache_pkg;

  import cal_pkg::*;

  // TIMING AND SIZES
  localparam int unsigned INSTALL_SLOTS = 4;
  localparam int unsigned INSTALL_SLOT_WIDTH = 3;  // counts 0 to INSTALL_SLOTS
  localparam int unsigned INSTALL_INDEX_WIDTH = 2;  // slot number, wraps at INSTALL_SLOTS
  localparam int unsigned INSTALL_FORCE_AGE = 4;  // cycles an install may wait for a free bank
  localparam int unsigned INSTALL_AGE_WIDTH = 3;
  localparam int unsigned MAINT_FORCE_AGE = 64;  // cycles a fill may wait for a free bank
  localparam int unsigned MAINT_AGE_WIDTH = 7;
  localparam int unsigned SCRUB_ROW_WIDTH = CACHE_BANK_SET_WIDTH + 1;  // counts 0 to CACHE_BANK_SETS
  localparam int unsigned PIPE_SEQ_WIDTH = 8;  // pipeline result sequence count
  localparam int unsigned ARB_FIFO_DEPTH = 4;
  localparam int unsigned ARB_FIFO_COUNT_WIDTH = 3;
  localparam int unsigned CACHE_WORD_WIDTH = 1 + RULE_INDEX_WIDTH + MISS_ID_WIDTH;

  typedef enum logic [1:0] {
    WAY_INVALID = 2'd0,
    WAY_PENDING = 2'd1,
    WAY_VALID   = 2'd2
  } cal_way_state_e;

  // Result RAM word, padded with zero spare bits to the RAM width. An install writes the owner,
  // a fill writes the rule. The way state flops tell the two apart.
  typedef struct packed {
    cal_rule_ref_t            rule;
    logic [MISS_ID_WIDTH-1:0] owner;
  } cal_cache_word_t;

  // What D knows about one way of its set
  typedef struct packed {
    logic            match;  // stored key equals the header key
    cal_cache_word_t word;
  } cal_cache_way_view_t;

  typedef cal_cache_way_view_t [CACHE_WAYS-1:0] cal_cache_set_view_t;

  // Header fields the cache carries from S7 to D
  typedef struct packed {
    cal_key_t                   key;
    logic [CACHE_SET_WIDTH-1:0] set;
    cal_exc_e                   exception;
    cal_sideband_t              sideband;
    logic                       rule_match;  // key matches the pending rule of an update
  } cal_cache_header_t;

  typedef struct packed {
    logic [CACHE_SET_WIDTH-1:0] set;
    logic [CACHE_WAY_WIDTH-1:0] way;
    cal_key_t                   key;
    logic [MISS_ID_WIDTH-1:0]   owner;
  } cal_cache_install_t;

  typedef struct packed {
    logic [CACHE_SET_WIDTH-1:0] set;
    logic [CACHE_WAY_WIDTH-1:0] way;
    cal_cache_word_t            word;
  } cal_cache_fill_t;

  // Pipeline result waiting in the arbiter
  typedef struct packed {
    logic          counted;    // from the cache, counted in the pipeline result sequence
    logic          tag_valid;  // a first fragment, written back as it leaves
    cal_frag_tag_t tag;
    cal_result_t   result;
  } cal_arb_entry_t;

endpackage
