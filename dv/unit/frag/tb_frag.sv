// Unit testbench of the fragment table against a series model written from the specification.
module tb_frag;

  import cal_pkg::*;
  import cal_frag_pkg::*;

  // SETTINGS
  localparam int MaxSeries = 2048;
  localparam int MaxHandles = 4096;
  localparam int WatchdogCycles = 20000;
  localparam logic [ACTION_WIDTH-1:0] ExceptionAction = 16'hEEE1;
  // A write-back must reach the table this many cycles before its series expires, so that the
  // model can tell the result from a timeout without knowing the queue timing.
  localparam int RaceMargin = 64;
  // Release bound, in cycles after the write-back, with the release port always ready
  localparam int ReleaseBound = 160;
  // A timed-out series must have released its parked fragments this many cycles after expiry
  localparam int SweepBound = 1700;
  // The table takes a write-back at the latest this many cycles after it is presented, and a
  // new series in that window may or may not find its entry reserved
  localparam int ReserveWindow = 64;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT WIRING
  cal_cfg_t                              cfg;
  logic                                  pipe_hold;
  logic                                  parser_valid_s7;
  cal_parse_t                            parser_result_s7;
  cal_sideband_t                         parser_sideband_s7;
  logic             [FRAG_SET_WIDTH-1:0] hash_frag_set_s7;
  logic                                  hash_cache_flush;
  logic                                  cache_frag_pop_d;
  logic                                  frag_cache_bypass_d;
  logic                                  frag_cache_tag_valid_d;
  cal_frag_tag_t                         frag_cache_tag_d;
  logic                                  frag_cache_hold_req;
  logic                                  frag_arb_valid_s10;
  cal_result_t                           frag_arb_result_s10;
  logic                                  frag_arb_release_valid;
  cal_result_t                           frag_arb_release_result;
  logic                                  arb_frag_release_ready;
  logic                                  arb_frag_wb_valid;
  cal_frag_tag_t                         arb_frag_wb_tag;
  cal_frag_result_t                      arb_frag_wb_result;
  logic                                  frag_arb_wb_ready;
  logic             [               2:0] frag_valid_stages;
  logic                                  frag_empty;

  cal_frag_table dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .pipe_hold              (pipe_hold),
      .parser_valid_s7        (parser_valid_s7),
      .parser_result_s7       (parser_result_s7),
      .parser_sideband_s7     (parser_sideband_s7),
      .hash_frag_set_s7       (hash_frag_set_s7),
      .hash_cache_flush       (hash_cache_flush),
      .cache_frag_pop_d       (cache_frag_pop_d),
      .frag_cache_bypass_d    (frag_cache_bypass_d),
      .frag_cache_tag_valid_d (frag_cache_tag_valid_d),
      .frag_cache_tag_d       (frag_cache_tag_d),
      .frag_cache_hold_req    (frag_cache_hold_req),
      .frag_arb_valid_s10     (frag_arb_valid_s10),
      .frag_arb_result_s10    (frag_arb_result_s10),
      .frag_arb_release_valid (frag_arb_release_valid),
      .frag_arb_release_result(frag_arb_release_result),
      .arb_frag_release_ready (arb_frag_release_ready),
      .arb_frag_wb_valid      (arb_frag_wb_valid),
      .arb_frag_wb_tag        (arb_frag_wb_tag),
      .arb_frag_wb_result     (arb_frag_wb_result),
      .frag_arb_wb_ready      (frag_arb_wb_ready),
      .frag_valid_stages      (frag_valid_stages),
      .frag_empty             (frag_empty)
  );

  // STIMULUS ITEMS
  typedef struct {
    bit       is_fragment;
    bit       is_first;
    bit       more;
    int       offset;       // 8-byte units
    int       length;       // payload bytes
    cal_exc_e exception;
    int       series;       // model series id, which fixes the name and the set
    int       gap;          // idle cycles before this header
    int       handle;
  } item_t;

  item_t stimulus[$];

  int  h_series_pending;
  bit  maybe_s10_last;
  int  s10_handle_last;
  bit  pipe_hold_prev;

  // Knobs
  string test_name;
  int    timeout_ticks;
  int    prescale;
  int    pop_percent;
  int    hold_percent;
  int    ready_percent;
  int    checks;
  longint cycle;

  function automatic void fail(string message);
    $fatal(1, "ERROR cycle %0d: %s", cycle, message);
  endfunction

  // SERIES NAMES AND SETS
  // Series 1000 and up come in pairs that share the series key and differ in scope only.
  int series_set[MaxSeries];
  cal_frag_result_t series_value[MaxSeries];
  int series_wb_delay[MaxSeries];  // -1: withheld until released by the test

  function automatic cal_frag_name_t series_name(int series);
    cal_frag_name_t name;
    int base;
    base = (series >= 1000) ? (series & ~1) : series;
    name = '0;
    if (base % 2 == 0) begin
      name.series.src_addr = {96'd0, 8'd10, 8'(base >> 8), 8'(base), 8'd1};
      name.series.dst_addr = {96'd0, 32'hC0A80001};
      name.series.id = {16'd0, 16'(base * 37 + 5)};
      name.series.protocol = 8'd17;
      name.series.version = 8'd4;
    end else begin
      name.series.src_addr = {32'h20010db8, 32'(base), 64'h1};
      name.series.dst_addr = {32'h20010db8, 32'hFFFF, 64'h2};
      name.series.id = 32'(base * 7919 + 3);
      name.series.protocol = 8'd0;
      name.series.version = 8'd6;
    end
    if ((series >= 1000) && (series % 2 == 1)) begin
      name.scope = 24'h00ABCD;
    end
    return name;
  endfunction

  // MODEL
  // One record per series id. A new round starts when a lookup finds the series absent.
  typedef struct {
    int start;
    int stop;
  } span_t;

  bit               m_live       [MaxSeries];
  longint           m_created    [MaxSeries];
  int               m_round      [MaxSeries];
  span_t            m_spans      [MaxSeries] [$];
  bit               m_total_known[MaxSeries];
  int               m_total      [MaxSeries];
  bit               m_known      [MaxSeries];
  bit               m_complete   [MaxSeries];
  cal_frag_result_t m_result     [MaxSeries];
  longint           m_known_cycle[MaxSeries];

  // Per handle
  typedef enum int {
    H_NONE,
    H_PASS,       // not handled by the table
    H_FIRST,      // first fragment, result through the cache
    H_EXCEPTION,  // table exception at D
    H_WAIT        // non-first, waits for the series result or its timeout
  } handle_kind_e;

  handle_kind_e h_kind                                              [MaxHandles];
  cal_exc_e     h_exception                                         [MaxHandles];
  int           h_series                                            [MaxHandles];
  int           h_round                                             [MaxHandles];
  longint       h_decided                                           [MaxHandles];
  bit           h_done                                              [MaxHandles];
  longint       h_done_cycle                                        [MaxHandles];
  cal_result_t  h_observed                                          [MaxHandles];
  int           h_order                                             [MaxHandles];
  int           order_count;
  int           outstanding;  // H_WAIT handles without a result yet
  int           park_full_count;
  int           deferrals;
  int           timeout_results;
  int           direct_results;
  int           released_results;
  longint       worst_release_wait;
  longint       worst_timeout_wait;

  // Write-back events
  int           known_writebacks;  // into a known result
  int           dropped_writebacks;  // to a freed entry
  int           guard_waits;  // writes held by a read
  int           watch_entry;  // -1 for none
  int           watch_allocations;
  int           watch_set;  // -1 for none
  int           watch_set_allocations;

  // Same-cycle paths reached
  int           old_word_reads;  // cycles with key RAM collisions answered with the old word
  int           stale_way_named;  // the old word named the series of the younger header
  int           state_forwards;

  // Directed checks
  int            coded_refusals;  // first fragments with a parser code refused by a check
  bit            reuse_check;  // the next tag must name reuse_tag_expected
  cal_frag_tag_t reuse_tag_expected;

  // Write-backs
  typedef struct {
    longint        due;
    cal_frag_tag_t tag;
    int            series;
    int            round;
  } writeback_t;

  writeback_t wb_pending [$];
  writeback_t wb_withheld[$];

  // Entries reserved by first fragments, until the table has surely taken their write-back
  typedef struct {
    int     series;
    int     round;
    longint presented;  // -1 until the write-back is presented
  } reservation_t;

  reservation_t reservations[$];

  // With a prescaler the tick phase of a series is not known to the model, so an age within
  // one tick of the timeout may go either way. Lookups must stay out of that window.
  function automatic bit expired(int series, longint now, bit strict = 1'b1);
    longint age;
    longint tick;
    if (!m_live[series]) return 1'b0;
    age  = now - m_created[series];
    tick = longint'(prescale) + 1;
    if (prescale == 0) return age > longint'(timeout_ticks);
    if (age >= (longint'(timeout_ticks) + 1) * tick) return 1'b1;
    if (age < longint'(timeout_ticks) * tick) return 1'b0;
    if (strict)
      fail($sformatf("stimulus: series %0d looked up within a tick of its timeout", series));
    return 1'b0;
  endfunction

  function automatic longint timeout_cycles();
    return longint'(timeout_ticks) * (longint'(prescale) + 1);
  endfunction

  function automatic void expire_series(int series);
    m_live[series] = 1'b0;
  endfunction

  function automatic void free_if_complete(int series);
    // The model frees a complete series once its result is known and no fragment waits
    bit waiting;
    waiting = 1'b0;
    for (int handle = 0; handle < MaxHandles; handle++) begin
      if ((h_kind[handle] == H_WAIT) && !h_done[handle] && (h_series[handle] == series)
          && (h_round[handle] == m_round[series])) begin
        waiting = 1'b1;
      end
    end
    if (m_live[series] && m_complete[series] && m_known[series] && !waiting) begin
      m_live[series] = 1'b0;
    end
  endfunction

  // Range rules: overlap (duplicates included), past a known total, a last fragment that ends
  // elsewhere than a known total or below a held range, a second first fragment, or a ninth
  // disjoint range.
  function automatic cal_exc_e span_check(int series, bit fresh, int start, int stop, bit first,
                                          bit last);
    span_t spans[$];
    int touching;
    if (!fresh) begin
      spans = m_spans[series];
    end
    foreach (spans[index]) begin
      if ((spans[index].start < stop) && (start < spans[index].stop)) begin
        return EXC_FRAG_OVERLAP;
      end
      if ((spans[index].start == start) && (spans[index].stop == stop)) begin
        return EXC_FRAG_OVERLAP;
      end
    end
    if (!fresh && m_total_known[series]) begin
      if (stop > m_total[series]) return EXC_FRAG_OVERLAP;
      if (last && (stop != m_total[series])) return EXC_FRAG_OVERLAP;
    end
    foreach (spans[index]) begin
      if (first && (spans[index].start == 0)) return EXC_FRAG_OVERLAP;
      if (last && (stop < spans[index].stop)) return EXC_FRAG_OVERLAP;
    end
    touching = 0;
    foreach (spans[index]) begin
      if ((spans[index].stop == start) || (spans[index].start == stop)) touching++;
    end
    if ((spans.size() == FRAG_RANGES) && (touching == 0)) begin
      return EXC_FRAG_RANGE_FULL;
    end
    return EXC_NONE;
  endfunction

  function automatic void span_record(int series, int start, int stop, bit last);
    span_t merged[$];
    span_t grown;
    grown.start = start;
    grown.stop  = stop;
    foreach (m_spans[series][index]) begin
      if ((m_spans[series][index].stop == grown.start) || (m_spans[series][index].start == grown.stop)) begin
        if (m_spans[series][index].start < grown.start) grown.start = m_spans[series][index].start;
        if (m_spans[series][index].stop > grown.stop) grown.stop = m_spans[series][index].stop;
      end else begin
        merged.push_back(m_spans[series][index]);
      end
    end
    merged.push_back(grown);
    m_spans[series] = merged;
    if (last) begin
      m_total_known[series] = 1'b1;
      m_total[series] = stop;
    end
    m_complete[series] = m_total_known[series] && (merged.size() == 1) && (merged[0].start == 0)
        && (merged[0].stop == m_total[series]);
  endfunction

  // Reserved entries of freed series also take a way. A write-back presented less than
  // ReserveWindow cycles ago may or may not have ended its reservation.
  function automatic void reserved_in_set(int set, longint now, inout int occupied,
                                          output int unsure);
    unsure = 0;
    foreach (reservations[index]) begin
      int series;
      series = reservations[index].series;
      if ((series_set[series] == set)
          && (!m_live[series] || (m_round[series] != reservations[index].round))) begin
        if ((reservations[index].presented < 0) || (now <= reservations[index].presented + 1)) begin
          occupied++;
        end else if (now < reservations[index].presented + ReserveWindow) begin
          unsure++;
        end
      end
    end
  endfunction

  function automatic void reservations_present(int series, int round, longint now);
    foreach (reservations[index]) begin
      if ((reservations[index].series == series) && (reservations[index].round == round)) begin
        reservations[index].presented = now;
      end
    end
  endfunction

  function automatic void reservations_expire(longint now);
    reservation_t kept[$];
    foreach (reservations[index]) begin
      if ((reservations[index].presented < 0)
          || (now < reservations[index].presented + ReserveWindow)) begin
        kept.push_back(reservations[index]);
      end
    end
    reservations = kept;
  endfunction

  function automatic int live_in_set(int set, longint now);
    int count;
    count = 0;
    for (int series = 0; series < MaxSeries; series++) begin
      if (m_live[series] && (series_set[series] == set)) begin
        free_if_complete(series);
        if (expired(series, now, 1'b0)) expire_series(series);
        if (m_live[series]) count++;
      end
    end
    return count;
  endfunction

  // Parked fragments the table may hold at most, and those it holds for certain
  function automatic void park_bounds(output int upper, output int lower);
    upper = 0;
    lower = 0;
    for (int handle = 0; handle < MaxHandles; handle++) begin
      if ((h_kind[handle] == H_WAIT) && !h_done[handle]) begin
        upper++;
        if (!m_known[h_series[handle]] || (h_round[handle] != m_round[h_series[handle]])) begin
          lower++;
        end
      end
    end
  endfunction

  // DECISION AT D
  // Expected outputs of the header decided now. A park-full outcome that the bounds cannot
  // settle is taken from the S10 result in the next cycle.
  bit       defer_valid;
  int       defer_handle;
  int       defer_start;
  int       defer_stop;
  bit       defer_last;
  bit       expect_s10;
  bit       maybe_s10;
  int       expect_s10_handle;
  cal_exc_e expect_s10_exception;

  function automatic void accept_wait(int handle, int series, longint now);
    h_kind[handle]   = H_WAIT;
    h_series[handle] = series;
    h_round[handle]  = m_round[series];
    h_order[handle]  = order_count++;
    outstanding++;
  endfunction

  function automatic void model_decide(item_t item, longint now, logic bypass, logic tag_valid,
                                       cal_frag_tag_t tag);
    bit lookup;
    bit fresh;
    int series;
    int start;
    int stop;
    cal_exc_e code;
    int upper;
    int lower;

    series = item.series;
    h_decided[item.handle] = now;
    h_done[item.handle] = 1'b0;
    if (reuse_check && tag_valid) begin
      if (tag.index != reuse_tag_expected.index) fail("new series not in the freed reserved entry");
      reuse_check = 1'b0;
    end
    lookup = item.is_fragment && ((item.exception == EXC_NONE)
        || (item.is_first && (item.exception != EXC_MAC_ERROR)));
    expect_s10 = 1'b0;
    maybe_s10 = 1'b0;
    if (!lookup) begin
      h_kind[item.handle] = H_PASS;
      if (bypass || tag_valid) fail($sformatf("handle %0d is not for the table", item.handle));
      checks++;
      return;
    end

    // Series lookup
    free_if_complete(series);
    if (expired(series, now)) expire_series(series);
    fresh = !m_live[series];
    code  = EXC_NONE;
    if (fresh) begin
      int occupied;
      int unsure;
      occupied = live_in_set(series_set[series], now);
      reserved_in_set(series_set[series], now, occupied, unsure);
      if (occupied >= FRAG_WAYS) begin
        code = EXC_FRAG_SET_FULL;
      end else if (occupied + unsure >= FRAG_WAYS) begin
        fail($sformatf("stimulus: series %0d needs a way within a reservation window", series));
      end
    end
    start = item.offset * 8;
    stop  = start + item.length;
    if (code == EXC_NONE) begin
      code = span_check(series, fresh, start, stop, item.is_first, !item.more);
    end

    // Outcome
    if (item.is_first) begin
      h_kind[item.handle] = (code == EXC_NONE) ? H_FIRST : H_EXCEPTION;
      h_exception[item.handle] = code;
      if (item.exception != EXC_NONE) begin
        h_kind[item.handle] = H_PASS;
        if (code != EXC_NONE) coded_refusals++;
        if (bypass || tag_valid)
          fail($sformatf("first fragment %0d with a parser exception", item.handle));
      end else if (code != EXC_NONE) begin
        if (!bypass || tag_valid)
          fail($sformatf("first fragment %0d expects %0d", item.handle, code));
        expect_s10 = 1'b1;
        expect_s10_exception = code;
      end else begin
        if (bypass || !tag_valid) fail($sformatf("first fragment %0d expects a tag", item.handle));
      end
      if (code == EXC_NONE) begin
        if (fresh) begin
          m_live[series] = 1'b1;
          m_round[series]++;
          m_created[series] = now;
          m_spans[series] = {};
          m_total_known[series] = 1'b0;
          m_known[series] = 1'b0;
          m_complete[series] = 1'b0;
        end
        span_record(series, start, stop, !item.more);
        if (item.exception != EXC_NONE) begin
          m_known[series] = 1'b1;
          m_known_cycle[series] = now;
          m_result[series].action = ExceptionAction;
          m_result[series].queue = '0;
          m_result[series].exception = item.exception;
        end else begin
          writeback_t writeback;
          reservation_t reservation;
          writeback.tag = tag;
          writeback.series = series;
          writeback.round = m_round[series];
          reservation.series = series;
          reservation.round = m_round[series];
          reservation.presented = -1;
          reservations.push_back(reservation);
          if (series_wb_delay[series] < 0) begin
            wb_withheld.push_back(writeback);
          end else begin
            writeback.due = now + series_wb_delay[series];
            wb_pending.push_back(writeback);
          end
        end
      end
      checks++;
      expect_s10_handle = item.handle;
      return;
    end

    // Non-first fragment
    if (!bypass || tag_valid) fail($sformatf("fragment %0d must bypass the cache", item.handle));
    expect_s10_handle = item.handle;
    if (code != EXC_NONE) begin
      h_kind[item.handle] = H_EXCEPTION;
      h_exception[item.handle] = code;
      expect_s10 = 1'b1;
      expect_s10_exception = code;
      checks++;
      return;
    end
    park_bounds(upper, lower);
    if (fresh || !m_known[series] || (upper >= FRAG_PARK_SLOTS)) begin
      if (lower >= FRAG_PARK_SLOTS) begin
        h_kind[item.handle] = H_EXCEPTION;
        h_exception[item.handle] = EXC_FRAG_PARK_FULL;
        expect_s10 = 1'b1;
        expect_s10_exception = EXC_FRAG_PARK_FULL;
        checks++;
        return;
      end
      if (upper >= FRAG_PARK_SLOTS) begin
        // Either outcome is allowed, resolved next cycle
        deferrals++;
        defer_valid = 1'b1;
        defer_handle = item.handle;
        defer_start = start;
        defer_stop = stop;
        defer_last = !item.more;
        maybe_s10 = 1'b1;
        return;
      end
    end
    if (fresh) begin
      m_live[series] = 1'b1;
      m_round[series]++;
      m_created[series] = now;
      m_spans[series] = {};
      m_total_known[series] = 1'b0;
      m_known[series] = 1'b0;
      m_complete[series] = 1'b0;
    end
    span_record(series, start, stop, !item.more);
    accept_wait(item.handle, series, now);
    maybe_s10 = 1'b1;
    checks++;
  endfunction

  // RESULT CHECKS
  function automatic void check_result(cal_result_t result, bit from_release);
    int handle;
    int series;
    handle = int'(result.handle);
    if (h_done[handle]) fail($sformatf("second result for handle %0d", handle));
    h_done[handle] = 1'b1;
    h_done_cycle[handle] = cycle;
    h_observed[handle] = result;
    checks++;
    case (h_kind[handle])
      H_EXCEPTION: begin
        if (from_release || (result.exception != h_exception[handle])
            || (result.action != ExceptionAction) || (result.queue != '0)) begin
          fail($sformatf(
               "handle %0d: exception %0d expected, got %0d action %h",
               handle,
               h_exception[handle],
               result.exception,
               result.action
               ));
        end
      end
      H_WAIT: begin
        series = h_series[handle];
        outstanding--;
        if (result.exception == EXC_FRAG_TIMEOUT) begin
          timeout_results++;
          if (!from_release) fail($sformatf("handle %0d: timeout at D", handle));
          if ((result.action != ExceptionAction) || (result.queue != '0)) fail("timeout fields");
          if ((h_round[handle] == m_round[series]) && m_known[series]
              && (m_known_cycle[series] + RaceMargin < m_created[series] + timeout_cycles())) begin
            fail($sformatf("handle %0d timed out although its result came in time", handle));
          end
          if (cycle < m_created_of(handle) + timeout_cycles() - longint'(prescale)) begin
            fail($sformatf("handle %0d timed out early", handle));
          end
          if (cycle > m_created_of(handle) + timeout_cycles() + longint'(SweepBound)) begin
            fail($sformatf(
                 "handle %0d timed out %0d cycles after its series expired",
                 handle,
                 cycle - m_created_of(
                     handle
                 ) - timeout_cycles()
                 ));
          end
          if (cycle - m_created_of(handle) - timeout_cycles() > worst_timeout_wait) begin
            worst_timeout_wait = cycle - m_created_of(handle) - timeout_cycles();
          end
        end else begin
          cal_frag_result_t expected;
          if ((h_round[handle] != m_round[series]) && !inst_known(handle)) begin
            fail($sformatf("handle %0d got a result for a series round without one", handle));
          end
          if (!inst_known(handle)) fail($sformatf("handle %0d released before its result", handle));
          expected = inst_result(handle);
          if (expected.exception != EXC_NONE) begin
            if ((result.exception != expected.exception) || (result.action != ExceptionAction)
                || (result.queue != '0)) begin
              fail($sformatf("handle %0d: series exception %0d expected", handle, expected.exception
                   ));
            end
          end else if ((result.exception != EXC_NONE) || (result.action != expected.action)
                       || (result.queue != expected.queue)) begin
            fail($sformatf(
                 "handle %0d: action %h queue %0d expected, got %h %0d exc %0d",
                 handle,
                 expected.action,
                 expected.queue,
                 result.action,
                 result.queue,
                 result.exception
                 ));
          end
          if (from_release) begin
            released_results++;
            if ((ready_percent == 100) && (cycle - inst_known_cycle(handle) > ReleaseBound)) begin
              fail($sformatf(
                   "handle %0d released %0d cycles after its result",
                   handle,
                   cycle - inst_known_cycle(
                       handle
                   )
                   ));
            end
            if (cycle - inst_known_cycle(handle) > worst_release_wait) begin
              worst_release_wait = cycle - inst_known_cycle(handle);
            end
          end else begin
            direct_results++;
          end
        end
        // Order within the series round
        for (int other = 0; other < MaxHandles; other++) begin
          if ((h_kind[other] == H_WAIT) && (h_series[other] == series)
              && (h_round[other] == h_round[handle]) && (h_order[other] < h_order[handle])
              && (!h_done[other] || (h_done_cycle[other] >= cycle))) begin
            fail($sformatf("handle %0d left before handle %0d of its series", handle, other));
          end
        end
      end
      default:
      fail($sformatf("unexpected result for handle %0d (kind %0d)", handle, h_kind[handle]));
    endcase
  endfunction

  // Result of an older round is kept per handle when the round ends
  bit               i_known      [MaxHandles];
  cal_frag_result_t i_result     [MaxHandles];
  longint           i_known_cycle[MaxHandles];
  longint           i_created    [MaxHandles];

  function automatic bit inst_known(int handle);
    if (h_round[handle] == m_round[h_series[handle]]) return m_known[h_series[handle]];
    return i_known[handle];
  endfunction

  function automatic cal_frag_result_t inst_result(int handle);
    if (h_round[handle] == m_round[h_series[handle]]) return m_result[h_series[handle]];
    return i_result[handle];
  endfunction

  function automatic longint inst_known_cycle(int handle);
    if (h_round[handle] == m_round[h_series[handle]]) return m_known_cycle[h_series[handle]];
    return i_known_cycle[handle];
  endfunction

  function automatic longint m_created_of(int handle);
    if (h_round[handle] == m_round[h_series[handle]]) return m_created[h_series[handle]];
    return i_created[handle];
  endfunction

  // Before a series starts a new round, its waiting handles keep the old round facts
  function automatic void snapshot_waiting(int series);
    for (int handle = 0; handle < MaxHandles; handle++) begin
      if ((h_kind[handle] == H_WAIT) && (h_series[handle] == series)
          && (h_round[handle] == m_round[series])) begin
        i_known[handle] = m_known[series];
        i_result[handle] = m_result[series];
        i_known_cycle[handle] = m_known_cycle[series];
        i_created[handle] = m_created[series];
      end
    end
  endfunction

  // PIPELINE STAND-IN
  // The flow cache FIFO at D (head and skid) and its registered hold are reproduced here, as
  // the contract of cal_flow_cache describes them.
  item_t  s7_item;
  bit     s7_valid;
  item_t  s8_item;
  bit     s8_valid;
  item_t  fifo                  [$];
  bit     hold_next;
  int     idle_left;
  longint last_progress;
  longint hold_cycles;
  longint fragment_cycles_first;
  int     fragments_sent;
  longint fragment_cycles_last;
  int     handle_next;

  function automatic void drive_s7();
    parser_valid_s7 = s7_valid;
    parser_result_s7 = '0;
    parser_sideband_s7 = '0;
    hash_frag_set_s7 = '0;
    if (s7_valid) begin
      parser_result_s7.exception = s7_item.exception;
      parser_result_s7.frag.is_fragment = s7_item.is_fragment;
      parser_result_s7.frag.is_first = s7_item.is_first;
      parser_result_s7.frag.more_fragments = s7_item.more;
      parser_result_s7.frag.offset = FRAG_OFFSET_WIDTH'(s7_item.offset);
      parser_result_s7.frag.payload_len = FRAG_LEN_WIDTH'(s7_item.length);
      parser_result_s7.frag.series = series_name(s7_item.series).series;
      parser_result_s7.frag.vni = series_name(s7_item.series).scope;
      parser_sideband_s7.handle = HANDLE_WIDTH'(s7_item.handle);
      hash_frag_set_s7 = FRAG_SET_WIDTH'(series_set[s7_item.series]);
    end
  endfunction

  // ONE CYCLE
  // The cycle is a class method because Verilator copies a module task into every caller, and
  // the tests call this one from about a hundred places.
  class cal_frag_cycle;
    static task step();
      bit pop;
      item_t head;
      @(negedge clk);
      cycle++;

      // Outputs registered at the last edge
      if (defer_valid) begin
        defer_valid = 1'b0;
        if (frag_arb_valid_s10 && (frag_arb_result_s10.exception == EXC_FRAG_PARK_FULL)) begin
          h_kind[defer_handle] = H_EXCEPTION;
          h_exception[defer_handle] = EXC_FRAG_PARK_FULL;
          park_full_count++;
        end else begin
          int series;
          series = h_series_pending;
          if (!m_live[series] || expired(series, cycle - 1)) begin
            if (m_live[series]) snapshot_waiting(series);
            m_live[series] = 1'b1;
            m_round[series]++;
            m_created[series] = cycle - 1;
            m_spans[series] = {};
            m_total_known[series] = 1'b0;
            m_known[series] = 1'b0;
            m_complete[series] = 1'b0;
          end
          span_record(series, defer_start, defer_stop, defer_last);
          accept_wait(defer_handle, series, cycle - 1);
        end
      end
      if (frag_arb_valid_s10) begin
        if (!(expect_s10 || maybe_s10_last) || (int'(frag_arb_result_s10.handle) != s10_handle_last)) begin
          fail($sformatf("unexpected S10 result for handle %0d", frag_arb_result_s10.handle));
        end
        check_result(frag_arb_result_s10, 1'b0);
      end else if (expect_s10) begin
        fail($sformatf("missing S10 result for handle %0d", s10_handle_last));
      end

      // Inputs of this cycle
      pipe_hold = hold_next;
      if (pipe_hold) hold_cycles++;
      if (!pipe_hold_prev) begin
        s8_item  = s7_item;
        s8_valid = s7_valid;
        s7_valid = 1'b0;
        if (idle_left > 0) begin
          idle_left--;
        end else if (stimulus.size() > 0) begin
          if (stimulus[0].gap > 0) begin
            idle_left = stimulus[0].gap - 1;
            stimulus[0].gap = 0;
          end else begin
            s7_item  = stimulus.pop_front();
            s7_valid = 1'b1;
            if (s7_item.is_fragment) begin
              fragments_sent++;
              if (fragment_cycles_first < 0) fragment_cycles_first = cycle;
              fragment_cycles_last = cycle;
            end
          end
        end
      end
      drive_s7();

      // Decision
      if ((fifo.size() > 0) != dut.u_decide.head_valid_q) begin
        fail("D FIFO stand-in out of step with the unit");
      end
      if ((fifo.size() > 0) && $isunknown({frag_cache_bypass_d, frag_cache_tag_valid_d})) begin
        fail("unknown decision outputs");
      end
      pop = 1'b0;
      if (fifo.size() > 0) pop = $urandom_range(99) < pop_percent;
      cache_frag_pop_d = pop;
      #1;
      expect_s10 = 1'b0;
      maybe_s10  = 1'b0;
      if (pop) begin
        head = fifo.pop_front();
        h_series_pending = head.series;
        prepare_round(head);
        model_decide(head, cycle, frag_cache_bypass_d, frag_cache_tag_valid_d, frag_cache_tag_d);
        last_progress = cycle;
      end
      maybe_s10_last = maybe_s10;
      s10_handle_last = expect_s10_handle;

      // Release port
      arb_frag_release_ready = $urandom_range(99) < ready_percent;
      #1;
      if (frag_arb_release_valid && arb_frag_release_ready) begin
        check_result(frag_arb_release_result, 1'b1);
        last_progress = cycle;
      end

      // Write-backs
      arb_frag_wb_valid = 1'b0;
      if (frag_arb_wb_ready && (wb_pending.size() > 0) && (wb_pending[0].due <= cycle)) begin
        writeback_t writeback;
        writeback = wb_pending.pop_front();
        arb_frag_wb_valid = 1'b1;
        arb_frag_wb_tag = writeback.tag;
        arb_frag_wb_result = series_value[writeback.series];
        reservations_present(writeback.series, writeback.round, cycle);
        if ((writeback.round == m_round[writeback.series]) && m_live[writeback.series] && !expired(
                writeback.series, cycle
            )) begin
          if (cycle + RaceMargin >= m_created[writeback.series] + timeout_cycles()) begin
            fail("stimulus: write-back too close to the series timeout");
          end
          m_known[writeback.series] = 1'b1;
          m_known_cycle[writeback.series] = cycle;
          m_result[writeback.series] = series_value[writeback.series];
        end
      end

      reservations_expire(cycle);
      if (dut.wb_write && dut.known_q[dut.wb_index]) known_writebacks++;
      if (dut.wb_pop && !dut.wb_write) dropped_writebacks++;
      if (dut.decide_update_d.valid && (int'(dut.decide_entry_d) == watch_entry)) begin
        watch_allocations++;
      end
      if (dut.decide_update_d.valid && (int'(dut.decide_set_d) == watch_set)) begin
        watch_set_allocations++;
      end
      if (dut.wb_wants && !dut.decide_result_write_d && !dut.wb_grant) begin
        guard_waits++;
      end
      if (dut.u_decide.state_forward && dut.u_decide.head_load) state_forwards++;
      old_word_answer();

      // Pipeline bookkeeping of this cycle
      if (!pipe_hold && s8_valid) begin
        fifo.push_back(s8_item);
        s8_valid = 1'b0;
      end
      if (fifo.size() > 2) fail("D FIFO stand-in overflow");
      hold_next = (fifo.size() == 2) || frag_cache_hold_req;
      if (!hold_next) hold_next = $urandom_range(99) < hold_percent;
      pipe_hold_prev = pipe_hold;

      if (cycle - last_progress > WatchdogCycles) fail("watchdog");
    endtask
  endclass

  task automatic step();
    cal_frag_cycle::step();
  endtask

  // OLD WORD MODE
  // The register file model answers a read that meets a write to its row with random data. The
  // macro may also return the old word, and with +old_word=1 every key RAM read does that, so
  // that the way written in the read cycle still names the series it held before.
  bit                 old_word_mode;
  logic [FRAG_WAYS-1:0] key_collision;
  logic [FRAG_WAYS-1:0] old_word_due;

  for (genvar way = 0; way < FRAG_WAYS; way++) begin : g_old_word
    assign key_collision[way] = dut.u_banks.g_way[way].u_key_ram.we
        && dut.u_banks.g_way[way].u_key_ram.re
        && (dut.u_banks.g_way[way].u_key_ram.waddr == dut.u_banks.g_way[way].u_key_ram.raddr);

    always @(negedge clk) begin
      if (old_word_due[way]) begin
        force dut.u_banks.g_way[way].u_key_ram.rdata = dut.u_banks.g_way[way].u_key_ram.read_data_q;
        @(posedge clk);
        #1;
        release dut.u_banks.g_way[way].u_key_ram.rdata;
      end
    end
  end

  // Called last in a cycle: arm the old word for the collisions of this cycle, and count the
  // view compares in which an old word named the younger header's series.
  function automatic void old_word_answer();
    for (int way = 0; way < FRAG_WAYS; way++) begin
      if (dut.u_view.fresh_q && dut.u_view.way_named[way] && dut.u_view.way_written[way]
          && old_word_due[way]) begin
        stale_way_named++;
      end
    end
    old_word_due = old_word_mode ? key_collision : '0;
    if (old_word_due != '0) old_word_reads++;
  endfunction

  // A series that starts a new round keeps the facts of the old one for its waiting handles
  function automatic void prepare_round(item_t item);
    if (item.is_fragment && m_live[item.series] && expired(item.series, cycle)) begin
      snapshot_waiting(item.series);
    end
  endfunction

  // STIMULUS BUILDERS
  int series_next;
  bit collect;
  bit odd_first;
  bit first_lead;
  item_t collected[8][$];
  int set_load[FRAG_SETS];

  // Cut a datagram into pieces of 8-byte multiples, then shuffle, duplicate and overlap
  task automatic add_series(int series, int set, int total, int pieces, int wb_delay,
                            int duplicates, int overlaps, bit lose, bit later_first,
                            cal_exc_e first_exception, int gap_max);
    item_t items[$];
    int cut[$];
    int position;
    item_t item;
    series_set[series] = set;
    series_wb_delay[series] = wb_delay;
    series_value[series].action = 16'($urandom());
    series_value[series].queue = 7'($urandom());
    series_value[series].exception = EXC_NONE;
    position = 0;
    for (int piece = 0; piece < pieces; piece++) begin
      int size;
      if (piece == pieces - 1) begin
        size = total - position;
      end else begin
        size = 8 * $urandom_range(1, (total - position) / 8 / (pieces - piece));
      end
      item = '{
          is_fragment: 1,
          is_first: (position == 0),
          more: (piece != pieces - 1),
          offset: position / 8,
          length: size,
          exception: EXC_NONE,
          series: series,
          gap: 0,
          handle: 0
      };
      if (position == 0) item.exception = first_exception;
      items.push_back(item);
      position += size;
    end
    if (lose && (items.size() > 2)) begin
      items.delete($urandom_range(1, items.size() - 2));
    end
    for (int copy = 0; copy < duplicates; copy++) begin
      int pick;
      pick = $urandom_range(1, items.size() - 1);
      item = items[pick];
      items.insert($urandom_range(pick + 1, items.size()), item);
    end
    for (int copy = 0; copy < overlaps; copy++) begin
      int pick;
      pick = $urandom_range(1, items.size() - 1);
      item = items[pick];
      if (item.offset > 0) begin
        item.offset = item.offset - 1;
        item.more   = 1'b1;
        items.insert($urandom_range(pick + 1, items.size()), item);
      end
    end
    if (first_lead) begin
      item = items.pop_front();
      items.shuffle();
      items.push_front(item);
    end else if (later_first) begin
      item = items.pop_front();
      items.shuffle();
      items.push_back(item);
    end else begin
      items.shuffle();
    end
    if (odd_first) begin
      // Every other piece first, so the ranges run out before the gaps are filled
      item_t odd [$];
      item_t rest[$];
      foreach (items[index]) begin
        if ((items[index].offset % 2 == 1) && (items[index].length == 8)) begin
          odd.push_back(items[index]);
        end else begin
          rest.push_back(items[index]);
        end
      end
      odd.sort() with (item.offset);
      rest.shuffle();
      items = {odd, rest};
    end
    foreach (items[index]) begin
      items[index].gap = $urandom_range(0, gap_max);
      items[index].handle = handle_next;
      handle_next = (handle_next + 1) % MaxHandles;
      if (collect) begin
        collected[series%8].push_back(items[index]);
      end else begin
        stimulus.push_back(items[index]);
      end
    end
  endtask

  // Round-robin merge of the collected series
  task automatic merge_collected();
    bit any;
    any = 1'b1;
    while (any) begin
      any = 1'b0;
      for (int lane = 0; lane < 8; lane++) begin
        if (collected[lane].size() > 0) begin
          stimulus.push_back(collected[lane].pop_front());
          any = 1'b1;
        end
      end
    end
  endtask

  task automatic add_plain(int count);
    item_t item;
    for (int index = 0; index < count; index++) begin
      item = '{
          is_fragment: 0,
          is_first: 0,
          more: 0,
          offset: 0,
          length: 0,
          exception: EXC_NONE,
          series: 0,
          gap: $urandom_range(0, 1),
          handle: handle_next
      };
      handle_next = (handle_next + 1) % MaxHandles;
      stimulus.push_back(item);
    end
  endtask

  // Run the pipeline until every header has left and every result is in
  task automatic run_until_drained(int extra);
    while ((stimulus.size() > 0) || s7_valid || s8_valid || (fifo.size() > 0)
           || (outstanding > 0) || (wb_pending.size() > 0) || defer_valid) begin
      step();
    end
    repeat (extra) step();
  endtask

  // Run until every header has been decided and every due write-back presented
  task automatic run_until_decided(int extra);
    while ((stimulus.size() > 0) || s7_valid || s8_valid || (fifo.size() > 0)
           || (wb_pending.size() > 0) || defer_valid) begin
      step();
    end
    repeat (extra) step();
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // TESTS
  // Random IPv4 and IPv6 series with shuffles, duplicates, overlaps, losses and exceptions
  task automatic test_random(int series_count);
    test_random_part(0, series_count, 1'b1);
  endtask

  task automatic test_random_part(int first, int last, bit drain);
    for (int index = first; index < last; index++) begin
      int series;
      int set;
      int total;
      int pieces;
      int wb_delay;
      int duplicates;
      int overlaps;
      bit lose;
      bit later_first;
      cal_exc_e first_exception;
      // Every tenth series shares its key with one five places earlier, in another scope
      if (index % 10 == 4) begin
        series = 1000 + 2 * index;
      end else if (index % 10 == 9) begin
        series = 1000 + 2 * (index - 5) + 1;
      end else begin
        series = index + 1;
      end
      set = ((series >= 1000) && (series % 2 == 1)) ? series_set[series-1] : index % FRAG_SETS;
      total = 8 * $urandom_range(8, 180);
      pieces = $urandom_range(2, 10);
      wb_delay = $urandom_range(0, 200);
      duplicates = $urandom_range(0, 2);
      overlaps = $urandom_range(0, 1);
      lose = $urandom_range(0, 5) == 0;
      later_first = $urandom_range(0, 1);
      if ($urandom_range(0, 15) == 0) first_exception = EXC_L4_BEYOND;
      else if ($urandom_range(0, 31) == 0) first_exception = EXC_MAC_ERROR;
      else first_exception = EXC_NONE;
      add_series(series, set, total, pieces, wb_delay, duplicates, overlaps, lose, later_first,
                 first_exception, 3);
      if (index % 7 == 0) add_plain(3);
      if ((index % 16 == 15) && drain) run_until_drained(0);
    end
    if (drain) run_until_drained(0);
  endtask

  // Dense stream, later fragments first, write-backs late, the park pool kept below full
  task automatic test_dense(int series_count, bit interleave);
    collect = interleave;
    for (int index = 0; index < series_count; index++) begin
      add_series(index + 1, (index * 5) % FRAG_SETS, 8 * $urandom_range(40, 160), 6, $urandom_range(
                 5, 60), 0, 0, 1'b0, 1'b1, EXC_NONE, 0);
      if (index % 6 == 5) begin
        merge_collected();
        // Feed in groups, so that at most two groups (60 fragments) wait at once
        while ((stimulus.size() > 0) || (outstanding > 30)) step();
      end
    end
    run_until_drained(0);
    // The stream is sized so that the model always knows the pool has room
    if (deferrals != 0) fail("dense stream reached an undecided park pool");
    if (count_exception(EXC_FRAG_PARK_FULL) != 0) fail("park pool refusal in the dense stream");
  endtask

  // Four series fill one set, a fifth is refused, and after the timeout the set takes it
  task automatic test_set_full();
    // The first four lose a piece, so they stay until their timeout
    for (int index = 0; index < 4; index++) begin
      add_series(100 + index, 9, 96, 3, 10, 0, 0, 1'b1, 1'b1, EXC_NONE, 0);
    end
    add_series(104, 9, 64, 2, 10, 0, 0, 1'b0, 1'b1, EXC_NONE, 0);
    // Keep the first fragments apart from the fifth series only
    run_until_drained(int'(timeout_cycles()) + SweepBound);
    add_series(200, 9, 64, 2, 10, 0, 0, 1'b0, 1'b1, EXC_NONE, 0);
    run_until_drained(20);
  endtask

  // More waiting fragments than park slots, with no first fragment in sight
  task automatic test_park_full();
    for (int index = 0; index < 70; index++) begin
      item_t item;
      series_set[300+index] = index % FRAG_SETS;
      series_wb_delay[300+index] = 0;
      item = '{
          is_fragment: 1,
          is_first: 0,
          more: 1,
          offset: 4,
          length: 16,
          exception: EXC_NONE,
          series: 300 + index,
          gap: 0,
          handle: handle_next
      };
      handle_next = (handle_next + 1) % MaxHandles;
      stimulus.push_back(item);
    end
    run_until_drained(int'(timeout_cycles()) + SweepBound);
    if (park_full_count + count_exception(EXC_FRAG_PARK_FULL) < 6) begin
      fail("park pool refusals missing");
    end
  endtask

  // A series times out while its first fragment's write-back is held back, then the same key
  // starts again and the stale write-back arrives
  task automatic test_stale();
    add_series(400, 12, 96, 4, -1, 0, 0, 1'b0, 1'b1, EXC_NONE, 0);
    while (stimulus.size() > 0) step();
    idle(int'(timeout_cycles()) + SweepBound);
    add_series(400, 12, 96, 4, -1, 0, 0, 1'b0, 1'b1, EXC_NONE, 0);
    // Its first fragment is last, so the stale write-back lands while the new one waits
    while (stimulus.size() > 0) step();
    idle(20);
    begin
      writeback_t stale;
      stale = wb_withheld.pop_front();
      stale.due = cycle;
      wb_pending.push_back(stale);
      series_value[400].action = 16'hBAD0;
    end
    idle(40);
    begin
      writeback_t fresh;
      fresh = wb_withheld.pop_front();
      fresh.due = cycle;
      series_value[400].action = 16'h600D;
      wb_pending.push_back(fresh);
    end
    run_until_drained(20);
  endtask

  function automatic void add_piece(int series, bit is_first, bit more, int offset, int length);
    item_t item;
    item = '{
        is_fragment: 1,
        is_first: is_first,
        more: more,
        offset: offset,
        length: length,
        exception: EXC_NONE,
        series: series,
        gap: 0,
        handle: handle_next
    };
    handle_next = (handle_next + 1) % MaxHandles;
    stimulus.push_back(item);
  endfunction

  function automatic void add_coded(int series, bit more, int offset, int length,
                                    cal_exc_e exception);
    add_piece(series, offset == 0, more, offset, length);
    stimulus[$].exception = exception;
  endfunction

  function automatic void series_setup(int series, int set, int wb_delay);
    series_set[series] = set;
    series_wb_delay[series] = wb_delay;
    series_value[series].action = 16'($urandom());
    series_value[series].queue = 7'($urandom());
    series_value[series].exception = EXC_NONE;
  endfunction

  task automatic release_withheld();
    writeback_t writeback;
    writeback = wb_withheld.pop_front();
    writeback.due = cycle;
    wb_pending.push_back(writeback);
  endtask

  // A first fragment without payload has the empty range [0, 0), which shares no byte with the
  // series, but a series takes one first fragment only. Even rounds send two empty first
  // fragments and then one with payload, odd rounds the reverse, so every round refuses two.
  task automatic test_empty_first(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int series;
      series = 960 + round;
      series_setup(series, (round * 3) % FRAG_SETS, 30);
      for (int piece = 0; piece < 6; piece++) begin
        add_piece(series, 1'b0, 1'b1, 1 + piece, 8);
      end
      if (round % 2 == 0) begin
        add_piece(series, 1'b1, 1'b1, 0, 0);
        add_piece(series, 1'b1, 1'b1, 0, 0);
        add_piece(series, 1'b1, 1'b1, 0, 8);
      end else begin
        add_piece(series, 1'b1, 1'b1, 0, 8);
        add_piece(series, 1'b1, 1'b1, 0, 0);
        add_piece(series, 1'b1, 1'b1, 0, 0);
      end
      add_piece(series, 1'b0, 1'b0, 7, 8);
      run_until_drained(0);
    end
    if (count_exception(EXC_FRAG_OVERLAP) != 2 * rounds) fail("second first fragments not refused");
    if (known_writebacks != 0) fail("a write-back reached a series with a known result");
  endtask

  // A first fragment's write-back is held while its series times out, and its set then takes
  // 4,096 new series, first coded single-fragment datagrams, which free their entry at once, and
  // last the last piece of a series whose first fragment follows. The held entry stays
  // reserved, so every new series takes another way, and the held write-back is dropped.
  task automatic test_generation_wrap();
    int     set;
    longint start;
    set = 21;
    add_series(980, set, 64, 2, -1, 0, 0, 1'b0, 1'b1, EXC_NONE, 0);
    while (stimulus.size() > 0) step();
    idle(int'(timeout_cycles()) + SweepBound);

    // Way 0 holds the reserved entry of the freed series
    watch_entry = set * FRAG_WAYS;
    watch_allocations = 0;
    watch_set = set;
    watch_set_allocations = 0;
    start = cycle;
    for (int index = 0; index < 4095; index++) begin
      add_series(981 + index % 8, set, 64, 1, 0, 0, 0, 1'b0, 1'b0, EXC_L4_BEYOND, 0);
    end
    series_setup(990, set, -1);
    series_value[990].action = 16'h600D;
    series_value[990].queue = 7'd5;
    add_piece(990, 1'b0, 1'b0, 4, 32);
    while (stimulus.size() > 0) step();
    idle(10);
    $display("MEASURE frag_wrap_allocations=%0d frag_wrap_cycles=%0d frag_wrap_reserved=%0d",
             watch_set_allocations, cycle - start, watch_allocations);
    if (watch_set_allocations != 4096) fail("the set did not take 4,096 series");
    if (watch_allocations != 0) fail("a new series took the reserved entry");

    // The first fragment of the last series, then the held write-back and the new one
    add_piece(990, 1'b1, 1'b1, 0, 32);
    while (stimulus.size() > 0) step();
    idle(20);
    series_value[980].action = 16'hBAD0;
    release_withheld();
    idle(40);
    release_withheld();
    run_until_drained(20);
    if (dropped_writebacks != 1) fail("the held write-back was not dropped");
  endtask

  // Every way of a set is reserved by a first fragment whose write-back is held while its series
  // times out. New series, one with a key of a freed series, get FRAG_SET_FULL until a held
  // write-back is taken, and the set then takes a new series.
  task automatic test_reserved_set_full();
    int set;
    set = 40;
    for (int index = 0; index < FRAG_WAYS; index++) begin
      series_setup(1100 + index, set, -1);
      add_piece(1100 + index, 1'b0, 1'b1, 8, 16);
      add_piece(1100 + index, 1'b1, 1'b1, 0, 32);
    end
    run_until_decided(0);
    idle(int'(timeout_cycles()) + SweepBound);
    if (timeout_results != FRAG_WAYS) fail("parked fragments of the freed series did not time out");

    series_setup(1110, set, 0);
    series_setup(1111, set, 0);
    add_piece(1110, 1'b1, 1'b1, 0, 64);
    add_piece(1111, 1'b0, 1'b1, 8, 64);
    add_piece(1100, 1'b0, 1'b0, 4, 8);
    // The result of the last piece leaves at S10, after the loop sees the pipeline empty
    run_until_drained(4);
    if (count_exception(EXC_FRAG_SET_FULL) != 3) fail("reserved set did not refuse new series");

    release_withheld();
    idle(ReserveWindow + 4);
    add_piece(1110, 1'b1, 1'b1, 0, 64);
    add_piece(1110, 1'b0, 1'b0, 8, 64);
    run_until_drained(0);
    for (int index = 1; index < FRAG_WAYS; index++) release_withheld();
    run_until_drained(20);
    if (count_exception(EXC_FRAG_SET_FULL) != 3) fail("set refused a series after a reservation ended");
    if (dropped_writebacks != FRAG_WAYS) fail("write-backs of freed series were not all dropped");
  endtask

  // One way of a set is reserved by a freed series and the three others hold live series. A
  // new series is refused, the held write-back is dropped, and the new series then takes the
  // entry of the freed one.
  task automatic test_reserved_drop();
    int set;
    cal_frag_tag_t held_tag;
    set = 41;
    series_setup(1200, set, -1);
    add_piece(1200, 1'b0, 1'b1, 8, 16);
    add_piece(1200, 1'b1, 1'b1, 0, 64);
    run_until_decided(0);
    held_tag = wb_withheld[0].tag;
    idle(int'(timeout_cycles()) * 3 / 4);
    for (int index = 0; index < 3; index++) begin
      series_setup(1201 + index, set, 0);
      add_piece(1201 + index, 1'b0, 1'b1, 8, 16);
    end
    run_until_decided(0);
    idle(int'(timeout_cycles()) / 4 + SweepBound);
    if (timeout_results != 1) fail("parked fragment of the freed series did not time out");

    series_setup(1210, set, 0);
    add_piece(1210, 1'b1, 1'b1, 0, 64);
    run_until_decided(2);
    if (count_exception(EXC_FRAG_SET_FULL) != 1) fail("reserved entry given to a new series");

    series_value[1200].action = 16'hBAD0;
    release_withheld();
    idle(ReserveWindow + 4);
    if (dropped_writebacks != 1) fail("write-back of the freed series was not dropped");
    reuse_tag_expected = held_tag;
    reuse_check = 1'b1;
    add_piece(1210, 1'b1, 1'b1, 0, 64);
    add_piece(1210, 1'b0, 1'b0, 8, 64);
    run_until_decided(2);
    if (reuse_check) fail("the new series took no tag");
    run_until_drained(20);
    if (count_exception(EXC_FRAG_SET_FULL) != 1) fail("freed entry not reused");
  endtask

  // A series takes one first fragment, empty or not, with or without a parser exception
  task automatic test_second_first();
    // Accepted first fragment, then an equal one, a shorter one and an empty one
    series_setup(1300, 50, 20);
    add_piece(1300, 1'b1, 1'b1, 0, 64);
    add_piece(1300, 1'b1, 1'b1, 0, 64);
    add_piece(1300, 1'b1, 1'b1, 0, 32);
    add_piece(1300, 1'b1, 1'b1, 0, 0);
    add_piece(1300, 1'b0, 1'b0, 8, 64);
    // Empty first fragment, then one with payload
    series_setup(1301, 51, 20);
    add_piece(1301, 1'b0, 1'b1, 8, 16);
    add_piece(1301, 1'b1, 1'b1, 0, 0);
    add_piece(1301, 1'b1, 1'b1, 0, 64);
    add_piece(1301, 1'b0, 1'b1, 10, 16);
    // First fragment with a parser code, then a clean one and a later piece
    series_setup(1302, 52, 20);
    add_coded(1302, 1'b1, 0, 64, EXC_BAD_IP);
    add_piece(1302, 1'b1, 1'b1, 0, 64);
    add_piece(1302, 1'b0, 1'b1, 8, 64);
    // Clean first fragment, then one with a parser code, then a later piece
    series_setup(1303, 53, 20);
    add_piece(1303, 1'b1, 1'b1, 0, 64);
    add_coded(1303, 1'b1, 0, 64, EXC_TRUNCATED);
    add_piece(1303, 1'b0, 1'b1, 8, 64);
    run_until_drained(0);
    if (count_exception(EXC_FRAG_OVERLAP) != 5) fail("second first fragments not refused");
    if (known_writebacks != 0) fail("a write-back reached a series with a known result");
  endtask

  // The pairs that test_second_first leaves out: an empty first fragment followed by a coded
  // one, with its write-back withheld for 20 cycles and without delay, and two coded ones. The
  // earlier one is empty in every pair, so only the one first fragment rule refuses the later
  // one, which keeps its parser code and records nothing.
  task automatic test_second_first_late();
    int refused_before;
    refused_before = coded_refusals;
    series_setup(1304, 54, 20);
    add_piece(1304, 1'b0, 1'b1, 8, 64);
    add_piece(1304, 1'b1, 1'b1, 0, 0);
    add_coded(1304, 1'b1, 0, 64, EXC_TRUNCATED);
    add_piece(1304, 1'b0, 1'b1, 16, 64);
    series_setup(1305, 55, 0);
    add_piece(1305, 1'b1, 1'b1, 0, 0);
    add_coded(1305, 1'b1, 0, 64, EXC_L4_BEYOND);
    add_piece(1305, 1'b0, 1'b1, 8, 64);
    series_setup(1306, 56, 20);
    add_piece(1306, 1'b0, 1'b1, 8, 64);
    add_coded(1306, 1'b1, 0, 0, EXC_BAD_IP);
    add_coded(1306, 1'b1, 0, 64, EXC_TRUNCATED);
    add_piece(1306, 1'b0, 1'b1, 16, 64);
    run_until_drained(0);
    if (coded_refusals - refused_before != 3) fail("later coded first fragments not refused");
    if (known_writebacks != 0) fail("a write-back reached a series with a known result");
  endtask

  // A first fragment with a parser code goes through every check. Refused, it records nothing
  // and writes nothing, and accepted, its range is recorded, also with a wrapped length.
  task automatic test_coded_first();
    // Overlap: the coded range is not recorded and the clean first fragment is taken later
    series_setup(1400, 60, 20);
    add_piece(1400, 1'b0, 1'b1, 8, 64);
    add_coded(1400, 1'b1, 0, 72, EXC_BAD_IP);
    add_piece(1400, 1'b1, 1'b1, 0, 64);
    // A wrapped payload length is recorded as it stands, so a later piece overlaps it
    series_setup(1401, 61, 20);
    add_coded(1401, 1'b1, 0, 65532, EXC_BAD_IP);
    add_piece(1401, 1'b0, 1'b1, 8, 64);
    add_piece(1401, 1'b0, 1'b0, 8191, 8);
    // A last fragment below a held range
    series_setup(1402, 62, 20);
    add_piece(1402, 1'b0, 1'b1, 8, 64);
    add_coded(1402, 1'b0, 0, 32, EXC_L4_BEYOND);
    add_piece(1402, 1'b1, 1'b1, 0, 64);
    run_until_drained(0);
    // Range full: eight disjoint pieces, then a coded first fragment adjacent to none
    series_setup(1403, 63, 20);
    for (int piece = 0; piece < FRAG_RANGES; piece++) begin
      add_piece(1403, 1'b0, 1'b1, 2 + 2 * piece, 8);
    end
    add_coded(1403, 1'b1, 0, 8, EXC_BAD_IP);
    add_piece(1403, 1'b1, 1'b1, 0, 16);
    run_until_drained(0);
    // Set full: four live series, then a coded first fragment and a later piece of a fifth
    for (int index = 0; index < FRAG_WAYS; index++) begin
      series_setup(1410 + index, 2, 0);
      add_piece(1410 + index, 1'b0, 1'b1, 8, 16);
    end
    series_setup(1414, 2, 0);
    add_coded(1414, 1'b1, 0, 64, EXC_BAD_IP);
    add_piece(1414, 1'b0, 1'b1, 8, 64);
    run_until_drained(0);
    if (count_exception(EXC_FRAG_OVERLAP) != 2) fail("coded range not recorded as it stands");
    if (count_exception(EXC_FRAG_SET_FULL) != 1) fail("set full outcome missing");
    if (coded_refusals < 4) fail("coded first fragments were not refused by each check");
  endtask

  // A last fragment that ends below a recorded range is refused and changes nothing
  task automatic test_last_short();
    series_setup(1500, 30, 20);
    add_piece(1500, 1'b1, 1'b1, 0, 40);
    add_piece(1500, 1'b0, 1'b1, 8, 64);
    add_piece(1500, 1'b0, 1'b0, 6, 8);
    add_piece(1500, 1'b0, 1'b0, 6, 0);
    add_piece(1500, 1'b0, 1'b1, 5, 24);
    add_piece(1500, 1'b0, 1'b0, 16, 32);
    // The series is freed in the cycle after the last of its results has been taken
    run_until_drained(4);
    if (count_exception(EXC_FRAG_OVERLAP) != 2) fail("short last fragments not refused");
    if (dut.valid_q != '0) fail("completed series not freed");
  endtask

  // An allocation at D in the cycle in which a younger header reads its set, with the key RAM
  // returning the old word of the written way, and back-to-back pieces of one series, whose
  // state is forwarded into the head register.
  task automatic test_same_cycle(int rounds);
    item_t filler;
    filler = '{
        is_fragment: 0,
        is_first: 0,
        more: 0,
        offset: 0,
        length: 0,
        exception: EXC_NONE,
        series: 0,
        gap: 0,
        handle: 0
    };
    old_word_mode = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int set;
      int base;
      set = 8 + round;
      base = 1600 + 8 * round;
      // Way 0 holds series Q while N completes in way 1
      series_setup(base, set, 0);
      add_piece(base, 1'b0, 1'b1, 8, 16);
      series_setup(base + 1, set, 0);
      add_piece(base + 1, 1'b1, 1'b1, 0, 16);
      add_piece(base + 1, 1'b0, 1'b0, 2, 16);
      run_until_decided(20);
      // Q completes, so N starts again in way 0 and way 1 keeps the old key of N
      add_piece(base, 1'b1, 1'b1, 0, 64);
      add_piece(base, 1'b0, 1'b0, 10, 16);
      run_until_decided(20);
      add_piece(base + 1, 1'b0, 1'b1, 4, 16);
      run_until_decided(4);
      // M takes way 1 at D while the next piece of N reads the set
      series_setup(base + 2, set, 0);
      add_piece(base + 2, 1'b0, 1'b1, 8, 16);
      filler.handle = handle_next;
      handle_next = (handle_next + 1) % MaxHandles;
      stimulus.push_back(filler);
      add_piece(base + 1, 1'b0, 1'b1, 6, 16);
      run_until_decided(4);
      add_piece(base + 1, 1'b1, 1'b1, 0, 32);
      add_piece(base + 1, 1'b0, 1'b0, 8, 16);
      add_piece(base + 2, 1'b1, 1'b1, 0, 64);
      add_piece(base + 2, 1'b0, 1'b0, 10, 16);
      // Back-to-back pieces of one series, the second an exact copy of the first
      series_setup(base + 3, set + 20, 0);
      add_piece(base + 3, 1'b0, 1'b1, 4, 16);
      add_piece(base + 3, 1'b0, 1'b1, 4, 16);
      add_piece(base + 3, 1'b0, 1'b1, 6, 16);
      add_piece(base + 3, 1'b1, 1'b1, 0, 32);
      add_piece(base + 3, 1'b0, 1'b0, 8, 16);
      run_until_drained(0);
    end
    $display("MEASURE frag_old_word_reads=%0d frag_stale_way_named=%0d frag_state_forwards=%0d",
             old_word_reads, stale_way_named, state_forwards);
    if (stale_way_named < rounds) fail("no old word named the series of the younger header");
    if (state_forwards < rounds) fail("no state was forwarded into the head register");
    if (count_exception(EXC_FRAG_OVERLAP) != rounds) fail("back-to-back copy not refused");
  endtask

  // A write-back that meets a run of coded first fragments, each of which writes the result
  // RAM at D, waits for its forced slot
  task automatic test_wb_forced();
    int longest_wait;
    longint held_before;
    series_setup(1700, 40, -1);
    add_piece(1700, 1'b1, 1'b1, 0, 64);
    run_until_decided(4);
    for (int index = 0; index < 16; index++) begin
      series_setup(1701 + index, index, 0);
      add_coded(1701 + index, 1'b1, 0, 64, EXC_BAD_IP);
    end
    repeat (2) step();
    release_withheld();
    held_before = hold_cycles;
    longest_wait = 0;
    for (int cycle_index = 0; cycle_index < 40; cycle_index++) begin
      step();
      if (int'(dut.wb_wait_q) > longest_wait) longest_wait = int'(dut.wb_wait_q);
    end
    run_until_drained(0);
    $display("MEASURE frag_wb_longest_wait=%0d", longest_wait);
    if (longest_wait < int'(FRAG_FORCE_AGE)) fail("write-back did not wait for its forced slot");
    if (hold_cycles == held_before) fail("the forced slot did not hold the pipeline");
  endtask

  // Many one-unit pieces in random order, so some series run out of ranges
  task automatic test_ranges(int series_count);
    for (int index = 0; index < series_count; index++) begin
      odd_first = index % 2 == 0;
      add_series(500 + index, index % FRAG_SETS, 8 * 20, 20, $urandom_range(0, 100), 2, 1, 1'b0,
                 $urandom_range(0, 1), EXC_NONE, 2);
      odd_first = 1'b0;
      if (index % 8 == 7) run_until_drained(0);
    end
    run_until_drained(0);
    if (count_exception(EXC_FRAG_RANGE_FULL) == 0) fail("no range-full outcome was exercised");
  endtask

  // Write-backs soon after the first fragment and slow later fragments, so most of them find
  // the series result at D
  task automatic test_direct(int series_count);
    for (int index = 0; index < series_count; index++) begin
      odd_first  = 1'b0;
      first_lead = 1'b1;
      add_series(700 + index, index % FRAG_SETS, 8 * $urandom_range(20, 100), 6, $urandom_range(0, 3
                 ), 1, 0, 1'b0, 1'b0, EXC_NONE, 40);
      first_lead = 1'b0;
      if (index % 8 == 7) run_until_drained(0);
    end
    run_until_drained(0);
    if (direct_results < series_count) fail("too few direct results");
  endtask

  // Every series is forgotten by a flush, so a repeated range starts a new series
  task automatic test_flush();
    item_t item;
    add_series(600, 3, 96, 3, 5, 0, 0, 1'b1, 1'b0, EXC_NONE, 0);
    run_until_drained(20);
    @(negedge clk);
    cycle++;
    hash_cache_flush = 1'b1;
    for (int series = 0; series < MaxSeries; series++) m_live[series] = 1'b0;
    @(negedge clk);
    cycle++;
    hash_cache_flush = 1'b0;
    item = '{
        is_fragment: 1,
        is_first: 0,
        more: 0,
        offset: 8,
        length: 32,
        exception: EXC_NONE,
        series: 600,
        gap: 0,
        handle: handle_next
    };
    handle_next = (handle_next + 1) % MaxHandles;
    stimulus.push_back(item);
    run_until_drained(20);
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset();
    test_random_part(0, 40, 1'b0);
    repeat (30) step();
    @(negedge clk);
    rst_n = 1'b0;
    parser_valid_s7 = 1'b0;
    cache_frag_pop_d = 1'b0;
    arb_frag_wb_valid = 1'b0;
    arb_frag_release_ready = 1'b0;
    pipe_hold = 1'b0;
    repeat (3) @(negedge clk);
    for (int series = 0; series < MaxSeries; series++) m_live[series] = 1'b0;
    for (int handle = 0; handle < MaxHandles; handle++) begin
      if (!h_done[handle]) h_kind[handle] = H_NONE;
    end
    outstanding = 0;
    stimulus = {};
    fifo = {};
    wb_pending = {};
    wb_withheld = {};
    reservations = {};
    s7_valid = 1'b0;
    s8_valid = 1'b0;
    idle_left = 0;
    hold_next = 1'b0;
    pipe_hold_prev = 1'b0;
    defer_valid = 1'b0;
    expect_s10 = 1'b0;
    maybe_s10 = 1'b0;
    maybe_s10_last = 1'b0;
    rst_n = 1'b1;
    test_random_part(40, 120, 1'b1);
  endtask

  function automatic int count_exception(cal_exc_e code);
    int count;
    count = 0;
    for (int handle = 0; handle < MaxHandles; handle++) begin
      if ((h_kind[handle] == H_EXCEPTION) && (h_exception[handle] == code) && h_done[handle])
        count++;
    end
    return count;
  endfunction

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("timeout=%d", timeout_ticks)) timeout_ticks = 4000;
    if (!$value$plusargs("prescale=%d", prescale)) prescale = 0;
    if (!$value$plusargs("pop=%d", pop_percent)) pop_percent = 80;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 5;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cfg = '0;
    cfg.frag_timeout = 16'(timeout_ticks);
    cfg.frag_prescale = 16'(prescale);
    cfg.exception_action = ExceptionAction;
    pipe_hold = 1'b0;
    pipe_hold_prev = 1'b0;
    hold_next = 1'b0;
    parser_valid_s7 = 1'b0;
    parser_result_s7 = '0;
    parser_sideband_s7 = '0;
    hash_frag_set_s7 = '0;
    hash_cache_flush = 1'b0;
    cache_frag_pop_d = 1'b0;
    arb_frag_release_ready = 1'b0;
    arb_frag_wb_valid = 1'b0;
    arb_frag_wb_tag = '0;
    arb_frag_wb_result = '0;
    s7_valid = 1'b0;
    s8_valid = 1'b0;
    fragment_cycles_first = -1;
    watch_entry = -1;
    watch_set = -1;
    old_word_mode = 1'b0;
    old_word_due = '0;
    for (int series = 0; series < MaxSeries; series++) series_set[series] = series % FRAG_SETS;

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    // Tick zero is the cycle after reset, and the model counts cycles from there
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    case (test_name)
      "random":   test_random(400);
      "dense":    test_dense(120, 1'b0);
      "dense_mix": test_dense(120, 1'b1);
      "set_full": test_set_full();
      "park_full": test_park_full();
      "stale":    test_stale();
      "ranges":   test_ranges(40);
      "flush":    test_flush();
      "direct":   test_direct(64);
      "reset":    test_reset();
      "empty_first": test_empty_first(16);
      "generation_wrap": test_generation_wrap();
      "reserved_set_full": test_reserved_set_full();
      "reserved_drop": test_reserved_drop();
      "second_first": test_second_first();
      "second_first_late": test_second_first_late();
      "coded_first": test_coded_first();
      "last_short": test_last_short();
      "same_cycle": test_same_cycle(4);
      "wb_forced": test_wb_forced();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase
    idle(int'(timeout_cycles()) + SweepBound);

    // Final accounting
    for (int handle = 0; handle < MaxHandles; handle++) begin
      if ((h_kind[handle] == H_WAIT) || (h_kind[handle] == H_EXCEPTION)) begin
        if (!h_done[handle]) fail($sformatf("handle %0d never left", handle));
      end
    end
    if (!frag_empty) fail("table not empty at the end");
    checks++;
    $display(
        "STATS deferrals=%0d fragments=%0d worst_timeout_wait=%0d known_writebacks=%0d guard_waits=%0d",
        deferrals, fragments_sent, worst_timeout_wait, known_writebacks, guard_waits);
    $display(
        "STATS direct=%0d released=%0d timeouts=%0d park_full=%0d overlap=%0d range_full=%0d set_full=%0d worst_release_wait=%0d hold_cycles=%0d fragment_span=%0d",
        direct_results, released_results, timeout_results, count_exception(EXC_FRAG_PARK_FULL),
        count_exception(EXC_FRAG_OVERLAP), count_exception(EXC_FRAG_RANGE_FULL), count_exception(
        EXC_FRAG_SET_FULL), worst_release_wait, hold_cycles,
        fragment_cycles_last - fragment_cycles_first);
    $display("RESULT PASS checks=%0d", checks);
    $finish;
  end

endmodule
