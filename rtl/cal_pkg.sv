// Shared widths, types and register addresses of the flow classification engine.
package cal_pkg;

  // HEADER INTERFACE
  localparam int unsigned HDR_BYTES = 128;
  localparam int unsigned HDR_WIDTH = HDR_BYTES * 8;
  localparam int unsigned HANDLE_WIDTH = 12;
  localparam int unsigned FRAME_LEN_WIDTH = 14;
  localparam int unsigned PORT_WIDTH = 2;
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned ACTION_WIDTH = 16;
  localparam int unsigned QUEUE_WIDTH = 7;
  localparam int unsigned EXC_WIDTH = 4;

  // FLOW KEY
  localparam int unsigned IP_ADDR_WIDTH = 128;
  localparam int unsigned L4_PORT_WIDTH = 16;
  localparam int unsigned PROTO_WIDTH = 8;
  localparam int unsigned VNI_WIDTH = 24;
  localparam int unsigned KEY_META_WIDTH = 8;
  localparam int unsigned KEY_WIDTH = 2 * IP_ADDR_WIDTH + 2 * L4_PORT_WIDTH + PROTO_WIDTH
      + VNI_WIDTH + KEY_META_WIDTH;

  // FLOW CACHE
  localparam int unsigned CACHE_SETS = 512;
  localparam int unsigned CACHE_SET_WIDTH = 9;
  localparam int unsigned CACHE_WAYS = 4;
  localparam int unsigned CACHE_WAY_WIDTH = 2;
  localparam int unsigned CACHE_BANK_SETS = CACHE_SETS / 2;
  localparam int unsigned CACHE_BANK_SET_WIDTH = CACHE_SET_WIDTH - 1;
  localparam int unsigned CACHE_RESULT_WIDTH = 24;
  localparam int unsigned PLRU_WIDTH = CACHE_WAYS - 1;

  // RULE STORE
  localparam int unsigned NUM_RULES = 4096;
  localparam int unsigned RULE_INDEX_WIDTH = 12;
  localparam int unsigned PRIORITY_WIDTH = 16;
  localparam int unsigned NUM_GROUPS = 16;
  localparam int unsigned GROUP_WIDTH = 4;
  localparam int unsigned STORE_BANKS = 2;
  localparam int unsigned STORE_ROWS = 2048;
  localparam int unsigned STORE_ROW_WIDTH = 11;
  localparam int unsigned STORE_SLOTS = 2;
  localparam int unsigned STORE_LOC_WIDTH = 1 + STORE_ROW_WIDTH + 1;  // bank, row, slot
  localparam int unsigned ACTION_RAM_WIDTH = 1 + ACTION_WIDTH + STORE_LOC_WIDTH;  // in use, action, location

  // MISS TRACKER
  localparam int unsigned MISS_ENTRIES = 32;
  localparam int unsigned MISS_ID_WIDTH = 5;
  localparam int unsigned POOL_SLOTS = 64;
  localparam int unsigned POOL_ID_WIDTH = 6;

  // FRAGMENT TABLE
  localparam int unsigned FRAG_SETS = 64;
  localparam int unsigned FRAG_SET_WIDTH = 6;
  localparam int unsigned FRAG_WAYS = 4;
  localparam int unsigned FRAG_ENTRIES = FRAG_SETS * FRAG_WAYS;
  localparam int unsigned FRAG_RANGES = 8;
  localparam int unsigned FRAG_PARK_SLOTS = 64;
  localparam int unsigned FRAG_OFFSET_WIDTH = 13;  // 8-byte units
  localparam int unsigned FRAG_LEN_WIDTH = 16;  // bytes
  localparam int unsigned FRAG_ID_WIDTH = 32;
  localparam int unsigned FRAG_KEY_WIDTH = 2 * IP_ADDR_WIDTH + FRAG_ID_WIDTH + 8 + 8;
  localparam int unsigned FRAG_WAY_WIDTH = 2;
  localparam int unsigned FRAG_INDEX_WIDTH = FRAG_SET_WIDTH + FRAG_WAY_WIDTH;

  // HASHES
  localparam int unsigned HASH_WIDTH = 32;
  localparam int unsigned RSS_KEY_BYTES = 40;
  localparam int unsigned RSS_KEY_WIDTH = RSS_KEY_BYTES * 8;
  localparam int unsigned RSS_TABLE_ENTRIES = 128;
  localparam int unsigned RSS_TABLE_INDEX_WIDTH = 7;
  localparam int unsigned RSS_INPUT_MAX_BYTES = 36;
  localparam int unsigned CACHE_HASH_KEY_WIDTH = KEY_WIDTH + HASH_WIDTH;

  // APB
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned COUNTER_WIDTH = 64;

  // ENCODINGS
  typedef enum logic [1:0] {
    PROFILE_OUTER = 2'd0,  // outer 5-tuple
    PROFILE_INNER = 2'd1,  // inner 5-tuple plus VNI or VSID
    PROFILE_L3    = 2'd2,  // addresses only
    PROFILE_RSVD  = 2'd3   // behaves as PROFILE_L3
  } cal_profile_e;

  typedef enum logic [1:0] {
    L3_NONE = 2'd0,
    L3_IPV4 = 2'd1,
    L3_IPV6 = 2'd2,
    L3_RSVD = 2'd3
  } cal_l3_e;

  typedef enum logic [1:0] {
    TUNNEL_NONE  = 2'd0,
    TUNNEL_VXLAN = 2'd1,
    TUNNEL_NVGRE = 2'd2,
    TUNNEL_RSVD  = 2'd3
  } cal_tunnel_e;

  // Lower nonzero codes take precedence when several apply.
  typedef enum logic [EXC_WIDTH-1:0] {
    EXC_NONE            = 4'd0,
    EXC_MAC_ERROR       = 4'd1,
    EXC_TRUNCATED       = 4'd2,
    EXC_BAD_IP          = 4'd3,
    EXC_L4_BEYOND       = 4'd4,
    EXC_UNSUPPORTED     = 4'd5,
    EXC_FRAG_OVERLAP    = 4'd6,
    EXC_FRAG_RANGE_FULL = 4'd7,
    EXC_FRAG_SET_FULL   = 4'd8,
    EXC_FRAG_PARK_FULL  = 4'd9,
    EXC_FRAG_TIMEOUT    = 4'd10
  } cal_exc_e;

  typedef enum logic [2:0] {
    RSS_NONE  = 3'd0,  // hash is zero
    RSS_V4_2  = 3'd1,
    RSS_V4_4  = 3'd2,
    RSS_V6_2  = 3'd3,
    RSS_V6_4  = 3'd4
  } cal_rss_kind_e;

  typedef enum logic [1:0] {
    CMD_NONE   = 2'd0,
    CMD_INSERT = 2'd1,
    CMD_DELETE = 2'd2,
    CMD_MASK   = 2'd3   // write the staged mask into the staged group
  } cal_cmd_e;

  typedef enum logic [3:0] {
    STATUS_OK          = 4'd0,
    STATUS_BUSY        = 4'd1,
    STATUS_INDEX_USED  = 4'd2,
    STATUS_INDEX_FREE  = 4'd3,
    STATUS_DUPLICATE   = 4'd4,
    STATUS_TABLE_FULL  = 4'd5,
    STATUS_GROUP_BUSY  = 4'd6,
    STATUS_BAD_COMMAND = 4'd7
  } cal_status_e;

  // KEY LAYOUT
  typedef struct packed {
    logic [PORT_WIDTH-1:0] port;
    cal_profile_e          profile;
    cal_l3_e               l3_type;
    cal_tunnel_e           tunnel_type;
  } cal_key_meta_t;

  // IPv4 addresses sit in bits [31:0] with the upper bits zero.
  typedef struct packed {
    logic [IP_ADDR_WIDTH-1:0] src_addr;
    logic [IP_ADDR_WIDTH-1:0] dst_addr;
    logic [L4_PORT_WIDTH-1:0] src_port;
    logic [L4_PORT_WIDTH-1:0] dst_port;
    logic [PROTO_WIDTH-1:0]   protocol;
    logic [VNI_WIDTH-1:0]     vni;
    cal_key_meta_t            meta;
  } cal_key_t;

  // FRAGMENTS
  typedef struct packed {
    logic [IP_ADDR_WIDTH-1:0] src_addr;
    logic [IP_ADDR_WIDTH-1:0] dst_addr;
    logic [FRAG_ID_WIDTH-1:0] id;
    logic [7:0]               protocol;  // zero for IPv6
    logic [7:0]               version;   // 4 or 6
  } cal_frag_key_t;

  typedef struct packed {
    logic                         is_fragment;
    logic                         is_first;        // offset zero
    logic                         more_fragments;
    logic [FRAG_OFFSET_WIDTH-1:0] offset;          // 8-byte units
    logic [FRAG_LEN_WIDTH-1:0]    payload_len;     // fragment payload bytes
    logic [VNI_WIDTH-1:0]         vni;             // scope of an inner fragment
    cal_frag_key_t                series;
  } cal_frag_info_t;

  // RSS
  typedef struct packed {
    logic inner;       // hash the inner headers of a tunnel
    logic udp_4tuple;  // add ports for UDP
    logic tcp_4tuple;  // add ports for TCP
    logic ipv6;
    logic ipv4;
  } cal_rss_set_t;

  typedef struct packed {
    cal_rss_kind_e            kind;
    logic [IP_ADDR_WIDTH-1:0] src_addr;
    logic [IP_ADDR_WIDTH-1:0] dst_addr;
    logic [L4_PORT_WIDTH-1:0] src_port;
    logic [L4_PORT_WIDTH-1:0] dst_port;
  } cal_rss_input_t;

  // PARSER OUTPUT
  typedef struct packed {
    cal_key_t       key;
    cal_exc_e       exception;
    cal_rss_input_t rss;
    cal_frag_info_t frag;
  } cal_parse_t;

  // Travels with every header from S0 to the result.
  typedef struct packed {
    logic [HANDLE_WIDTH-1:0] handle;
    logic [PORT_WIDTH-1:0]   port;
    logic                    rss_bank;  // RSS copy sampled at S0
    logic                    epoch;     // rule set epoch sampled at S0
  } cal_sideband_t;

  // Names the series entry that a first fragment's result is written back to. The entry stays
  // reserved until the write-back is taken, so the index alone names the series.
  typedef struct packed {
    logic [FRAG_INDEX_WIDTH-1:0] index;
  } cal_frag_tag_t;

  // A field named queue only makes Verilator rename the symbol in its generated C++.
  // verilator lint_off SYMRSVDWORD
  typedef struct packed {
    logic [ACTION_WIDTH-1:0] action;
    logic [QUEUE_WIDTH-1:0]  queue;
    cal_exc_e                exception;
  } cal_frag_result_t;
  // verilator lint_on SYMRSVDWORD

  // RESULTS
  typedef struct packed {
    logic                        no_match;
    logic [RULE_INDEX_WIDTH-1:0] index;
  } cal_rule_ref_t;

  typedef struct packed {
    logic [HANDLE_WIDTH-1:0] handle;
    logic [ACTION_WIDTH-1:0] action;
    logic [QUEUE_WIDTH-1:0]  queue;
    cal_exc_e                exception;
  } cal_result_t;

  // CONFIGURATION
  typedef struct packed {
    cal_profile_e profile;
    cal_rss_set_t rss_set;
  } cal_port_cfg_t;

  typedef struct packed {
    logic                                enable;
    logic [L4_PORT_WIDTH-1:0]            vxlan_port;
    cal_port_cfg_t [NUM_PORTS-1:0]       port_cfg;
    logic [ACTION_WIDTH-1:0]             default_action;
    logic [ACTION_WIDTH-1:0]             exception_action;
    logic [15:0]                         frag_timeout;   // ticks
    logic [15:0]                         frag_prescale;  // cycles per tick, minus one
  } cal_cfg_t;

  localparam cal_cfg_t CFG_RESET = '{
      enable: 1'b0,
      vxlan_port: 16'd4789,
      port_cfg: '0,
      default_action: '0,
      exception_action: '0,
      frag_timeout: 16'd1000,
      frag_prescale: 16'd383
  };

  typedef struct packed {
    cal_cmd_e                    cmd;
    cal_key_t                    value;
    logic [GROUP_WIDTH-1:0]      group;
    logic [PRIORITY_WIDTH-1:0]   priority_level;
    logic [RULE_INDEX_WIDTH-1:0] index;
    logic [ACTION_WIDTH-1:0]     action;
  } cal_rule_cmd_t;

  // COUNTER EVENTS
  typedef struct packed {
    logic header;       // header accepted
    logic result;       // result transferred
    logic hit;          // lookup found its key valid or pending
    logic merge;        // subset of hit
    logic miss;         // lookup installed a new way
    logic fill;         // fill written, way valid
    logic evict;        // install replaced a valid way
    logic exception;    // result with a nonzero exception code
    logic frag_timeout; // fragment left with FRAG_TIMEOUT
    logic search;       // rule search started
    logic probe;        // group probe issued
    logic stall;        // hdr_valid while hdr_ready is low
  } cal_events_t;

  // REGISTER MAP (byte addresses)
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_VXLAN_PORT = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PORT_CFG0 = 12'h010;  // four ports, 4-byte stride
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DEFAULT_ACTION = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_EXCEPTION_ACTION = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FRAG_TIMEOUT = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FRAG_PRESCALE = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RSS_CTRL = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RSS_KEY0 = 12'h040;  // ten words
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RSS_TABLE0 = 12'h080;  // 32 words, 4 entries each
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CACHE_KEY0 = 12'h100;  // twelve words
  localparam logic [APB_ADDR_WIDTH-1:0] REG_HASH_WINDOW_LAST = 12'h12F;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RULE_VALUE0 = 12'h200;  // eleven words
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RULE_INFO = 12'h230;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RULE_PRIORITY = 12'h234;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RULE_ACTION = 12'h238;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RULE_CMD = 12'h23C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RULE_STATUS = 12'h240;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_UPDATE_CYCLES = 12'h244;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_COUNTER0 = 12'h400;  // low word, high word at +4
  localparam int unsigned COUNTER_STRIDE = 8;

  localparam int unsigned RSS_KEY_WORDS = RSS_KEY_WIDTH / 32;
  localparam int unsigned RSS_TABLE_WORDS = RSS_TABLE_ENTRIES / 4;
  localparam int unsigned CACHE_KEY_WORDS = (CACHE_HASH_KEY_WIDTH + 31) / 32;
  localparam int unsigned RULE_VALUE_WORDS = (KEY_WIDTH + 31) / 32;

  typedef enum logic [3:0] {
    COUNT_HIT          = 4'd0,
    COUNT_MISS         = 4'd1,
    COUNT_MERGE        = 4'd2,
    COUNT_FILL         = 4'd3,
    COUNT_EVICT        = 4'd4,
    COUNT_EXCEPTION    = 4'd5,
    COUNT_FRAG_TIMEOUT = 4'd6,
    COUNT_HEADER       = 4'd7,
    COUNT_RESULT       = 4'd8,
    COUNT_SEARCH       = 4'd9,
    COUNT_PROBE        = 4'd10,
    COUNT_STALL        = 4'd11
  } cal_counter_e;
  localparam int unsigned NUM_COUNTERS = 12;

  localparam logic [31:0] CAL_ID_VALUE = 32'hCA1F_0100;

endpackage
