// Types of the miss tracker and its bound checker.
package cal_tracker_pkg;

  import cal_pkg::*;

  // Must equal the width of the pipeline result count of the flow cache and the arbiter.
  localparam int unsigned TRACKER_SEQ_WIDTH = 8;
  localparam int unsigned RELEASE_FIFO_DEPTH = 2;
  localparam int unsigned RELEASE_COUNT_WIDTH = 2;

  // A drained entry (fill requested) is in FILL_WAIT, FILL or DONE.
  typedef enum logic [2:0] {
    ENTRY_FREE      = 3'd0,
    ENTRY_SEARCH    = 3'd1,  // search outstanding, packets merge
    ENTRY_RELEASE   = 3'd2,  // action stored, chain releasing, packets still merge
    ENTRY_FILL_WAIT = 3'd4,  // chain drained, fill queued
    ENTRY_FILL      = 3'd5,  // fill offered to the cache
    ENTRY_DONE      = 3'd6   // fill taken, waiting for the cache to free the entry
  } cal_entry_state_e;

  // Entry fields written at allocation and at the search answer. The state qualifies them.
  typedef struct packed {
    logic [CACHE_SET_WIDTH-1:0]   set;
    logic [CACHE_WAY_WIDTH-1:0]   way;
    logic                         epoch;
    logic [TRACKER_SEQ_WIDTH-1:0] seq;     // pipeline results issued before the allocation
    cal_rule_ref_t                result;
    logic [ACTION_WIDTH-1:0]      action;
  } cal_entry_info_t;

  // One waiting packet and the slot after it in its chain
  typedef struct packed {
    logic [HANDLE_WIDTH-1:0]  handle;
    logic [QUEUE_WIDTH-1:0]   rss_queue;
    logic                     frag_tag_valid;  // a first fragment, its result is written back
    cal_frag_tag_t            frag_tag;
    logic [POOL_ID_WIDTH-1:0] link;
  } cal_pool_slot_t;

endpackage
