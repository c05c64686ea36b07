// FRAGMENT TABLE CONSTANTS
localparam longint CAL_FRAG_D_OFFSET = 10;  // acceptance to the D stage
// Widens both timeout edges to cover D-stage skew between two headers and the sweep.
localparam longint CAL_FRAG_EDGE_MARGIN = 64;
// A write-back reaches the series at most this long after the first fragment's result leaves.
localparam longint CAL_FRAG_WRITEBACK_SLACK = 64;
localparam longint CAL_FRAG_RELEASE_BOUND = 1024;  // result known to a parked fragment's result
localparam longint CAL_FRAG_SWEEP_BOUND = 1538;  // expiry to freeing by the sweep
localparam longint CAL_FRAG_RESERVE_TAIL = 64;  // first offer of a first fragment to its free entry
// A timed-out fragment leaves within this time of its sweep deadline while the port is ready.
localparam longint CAL_FRAG_TIMEOUT_RELEASE = 256;
// Results of one series that can sit between the table and the result port, with a wide margin.
localparam int CAL_FRAG_RESULT_PATH = 16;

typedef enum int {
  FRAG_ROUTE_NONE,     // not handled by the table
  FRAG_ROUTE_FIRST,    // classified through the cache, result written back
  FRAG_ROUTE_WAIT,     // result comes from the series
  FRAG_ROUTE_REFUSED,  // fragment table exception
  FRAG_ROUTE_EITHER    // overlap, or parks in a new series if the old one was already freed
} cal_frag_route_e;

typedef struct {
  cal_frag_route_e kind;
  cal_exc_e        exception;
  string           error;
} cal_frag_route_t;

// ONE SERIES
class cal_frag_series;
  // Set by the caller after new(). Verilator 5.052 passes a packed struct field to a constructor
  // with the next field's bits still above it, so key and scope never compared equal.
  cal_frag_key_t key;
  logic [VNI_WIDTH-1:0] scope;
  int set;
  int serial;
  longint alloc_cycle;
  longint expire_min;
  longint expire_max;
  longint sweep_max;  // freed by now whatever the lookups
  longint free_max;  // the sweep bound, or earlier once a lookup of its set finds it expired
  int range_start[$];
  int range_end[$];
  int total_len;
  bit phantom;  // may or may not exist, see FRAG_ROUTE_EITHER
  int timeout_low;  // FRAG_TIMEOUT and FRAG_PRESCALE values seen while the series lived
  int timeout_high;
  int prescale_low;
  int prescale_high;

  bit first_seen;
  bit carries_tag;  // first fragment carries the entry through the cache, entry reserved
  longint first_cycle;
  longint first_done;  // transfer cycle of the first fragment's result, -1 before
  longint writeback_min;  // earliest cycle its result can have entered the result port register
  cal_frag_result_t result;

  longint waiting[$];  // open fragments that take the series result, by order
  longint last_done;
  bit timed_out;
  longint freed_seen;  // first FRAG_TIMEOUT result of the series, so it was freed by then

  function new(int set, int serial, longint now, int timeout, int prescale);
    longint tick;
    key = '0;
    scope = '0;
    this.set = set;
    this.serial = serial;
    alloc_cycle = now;
    tick = longint'(prescale) + 1;
    expire_min = now + longint'(timeout) * tick + 1 - CAL_FRAG_EDGE_MARGIN;
    expire_max = now + (longint'(timeout) + 1) * tick + CAL_FRAG_EDGE_MARGIN;
    sweep_max = expire_max + CAL_FRAG_D_OFFSET + CAL_FRAG_SWEEP_BOUND;
    free_max = sweep_max;
    total_len = -1;
    phantom = 1'b0;
    timeout_low = timeout;
    timeout_high = timeout;
    prescale_low = prescale;
    prescale_high = prescale;
    first_seen = 1'b0;
    carries_tag = 1'b0;
    first_cycle = -1;
    first_done = -1;
    writeback_min = -1;
    result = '0;
    last_done = -1;
    timed_out = 1'b0;
    freed_seen = -1;
  endfunction

  // The specification does not say whether a live series ages by the values at its allocation
  // or by the current ones, so both edges are widened to every value seen, with one tick of the
  // largest prescale on each side for a tick cut short or stretched by the write.
  function void widen(int timeout, int prescale);
    longint tick_low;
    longint tick_high;
    longint previous_sweep;
    if (timeout < timeout_low) timeout_low = timeout;
    if (timeout > timeout_high) timeout_high = timeout;
    if (prescale < prescale_low) prescale_low = prescale;
    if (prescale > prescale_high) prescale_high = prescale;
    previous_sweep = sweep_max;
    tick_low = longint'(prescale_low) + 1;
    tick_high = longint'(prescale_high) + 1;
    expire_min = alloc_cycle + longint'(timeout_low) * tick_low + 1 - tick_high -
        CAL_FRAG_EDGE_MARGIN;
    expire_max = alloc_cycle + (longint'(timeout_high) + 2) * tick_high + CAL_FRAG_EDGE_MARGIN;
    sweep_max = expire_max + CAL_FRAG_D_OFFSET + CAL_FRAG_SWEEP_BOUND;
    if (free_max >= previous_sweep) free_max = sweep_max;
  endfunction

  function bit complete();
    return total_len >= 0 && range_start.size() == 1 && range_start[0] == 0 &&
        range_end[0] == total_len;
  endfunction

  // Freed once complete, known and without parked fragments. Taken as certain only when the
  // first fragment's result and every waiting fragment's result have left the engine.
  function bit surely_closed(longint now);
    if (!complete() || first_done < 0 || waiting.size() != 0) return 1'b0;
    return now >= first_done + CAL_FRAG_WRITEBACK_SLACK &&
        now >= last_done + CAL_FRAG_WRITEBACK_SLACK;
  endfunction

  // Waiting fragments still in the park pool for certain at the D stage of a header accepted
  // now. Up to one result a cycle leaves before that D, and some sit on the way to the port.
  function int surely_parked();
    return waiting.size() - int'(CAL_FRAG_D_OFFSET) - 1 - CAL_FRAG_RESULT_PATH;
  endfunction

  // Series that a lookup can match: 2 present, 1 unknown, 0 freed
  function int presence(longint now);
    if (timed_out || now >= expire_max) return 0;
    if (phantom) return 1;
    if (now + CAL_FRAG_D_OFFSET >= expire_min) return 1;
    if (complete()) begin
      if (surely_closed(now)) return 0;
      if (surely_parked() > 0) return 2;
      if (now >= first_cycle + CAL_FRAG_D_OFFSET) return 1;
    end
    return 2;
  endfunction

  // Entry reserved by a first fragment whose write-back may still come: 2 surely, 1 perhaps.
  // It ends within 64 cycles of the first offer at the port, which is no later than the transfer.
  function int reserved(longint now, bit frozen);
    if (!carries_tag) return 0;
    if (first_done >= 0) return now + CAL_FRAG_D_OFFSET >= first_done + CAL_FRAG_RESERVE_TAIL ? 0 : 1;
    return frozen ? 2 : 1;
  endfunction

  // Way held by a live series or a reservation: 2 surely, 1 perhaps, 0 free
  function int occupancy(longint now, bit frozen);
    int live;
    int held;
    live = presence(now);
    held = reserved(now, frozen);
    return live > held ? live : held;
  endfunction

  function string range_check(int start, int stop, bit last, bit first, output cal_exc_e code);
    int merged;
    code = EXC_NONE;
    foreach (range_start[index]) begin
      if (start < range_end[index] && stop > range_start[index]) code = EXC_FRAG_OVERLAP;
      if (start == stop && range_start[index] == start && range_end[index] == stop) begin
        code = EXC_FRAG_OVERLAP;
      end
      if (last && range_end[index] > stop) code = EXC_FRAG_OVERLAP;
    end
    if (first && first_seen) code = EXC_FRAG_OVERLAP;
    if (total_len >= 0 && stop > total_len) code = EXC_FRAG_OVERLAP;
    if (last && total_len >= 0 && stop != total_len) code = EXC_FRAG_OVERLAP;
    if (code != EXC_NONE) return "";
    merged = range_start.size() + 1;
    foreach (range_start[index]) begin
      if (range_end[index] == start || range_start[index] == stop) merged--;
    end
    if (merged > int'(FRAG_RANGES)) code = EXC_FRAG_RANGE_FULL;
    return "";
  endfunction

  function void record(int start, int stop, bit last);
    int position;
    if (last) total_len = stop;
    for (int index = range_start.size() - 1; index >= 0; index--) begin
      if (range_end[index] == start) begin
        start = range_start[index];
        range_start.delete(index);
        range_end.delete(index);
      end else if (range_start[index] == stop) begin
        stop = range_end[index];
        range_start.delete(index);
        range_end.delete(index);
      end
    end
    position = 0;
    while (position < range_start.size() && range_start[position] < start) position++;
    range_start.insert(position, start);
    range_end.insert(position, stop);
  endfunction

endclass

// A fragment whose result depends on its series
class cal_frag_wait;
  cal_frag_series series;
  int handle;
  longint order;  // acceptance order among waiting fragments
  longint accept_cycle;
  bit either;  // FRAG_OVERLAP is allowed as well
endclass

// SERIES TABLE
class cal_model_frag;
  cal_frag_series entries[$];
  cal_frag_wait waits[int];
  cal_frag_series firsts[int];
  longint next_order;
  int serial;
  longint release_max;  // first fragment's result to a waiting fragment's result
  longint park_max;  // acceptance to result of a fragment that waited
  int timeouts_seen;
  int either_overlap;
  int either_timeout;
  int queued_behind;  // parked behind parked fragments of a series with a known result
  int overlap_parked;  // overlaps on a complete series that still holds parked fragments
  longint last_transfer;

  // The test holds the result port with another result offered, so no first fragment's result
  // can enter the port register and every reservation holds.
  bit frozen;
  longint frozen_used;  // last acceptance that relied on it
  bit sweep_checked;  // the port is always ready, so timed-out fragments leave by the sweep bound
  longint timeout_late_max;  // FRAG_TIMEOUT transfer after the sweep deadline
  int reserved_full;  // FRAG_SET_FULL predicted with a reserved way in the set
  int reserved_in_set;  // freed series still reserved in the set of the last set_load

  function new();
    reset();
  endfunction

  function void reset();
    entries.delete();
    waits.delete();
    firsts.delete();
    next_order = 0;
    serial = 0;
    release_max = 0;
    park_max = 0;
    timeouts_seen = 0;
    either_overlap = 0;
    either_timeout = 0;
    queued_behind = 0;
    overlap_parked = 0;
    last_transfer = -1;
    frozen = 1'b0;
    frozen_used = -1;
    sweep_checked = 1'b0;
    timeout_late_max = -1;
    reserved_full = 0;
  endfunction

  function void freeze();
    frozen = 1'b1;
  endfunction

  // Returns an error when a lookup that counted on the freeze may reach D after its end.
  function string unfreeze(longint now);
    frozen = 1'b0;
    if (frozen_used >= 0 && now < frozen_used + CAL_FRAG_D_OFFSET + CAL_FRAG_EDGE_MARGIN) begin
      return $sformatf("result port released %0d cycles after a lookup that needed it held",
                       now - frozen_used);
    end
    return "";
  endfunction

  // A cache hash key write clears every series. The engine is empty then.
  function void clear();
    entries.delete();
  endfunction

  // A FRAG_TIMEOUT or FRAG_PRESCALE write. A series that may already be expired but is not surely
  // freed could be revived by a larger value, so the tests make no such write while one exists.
  function string config_change(longint now, int old_timeout, int old_prescale, int timeout,
                                int prescale);
    string message;
    bit larger;
    message = "";
    larger  = timeout > old_timeout || prescale > old_prescale;
    foreach (entries[index]) begin
      if (now >= entries[index].free_max || entries[index].freed_seen >= 0 ||
          entries[index].surely_closed(now)) begin
        continue;
      end
      if (larger && now + CAL_FRAG_D_OFFSET + CAL_FRAG_EDGE_MARGIN >= entries[index].expire_min) begin
        message = $sformatf("timeout register written while series %0d may be expired",
                            entries[index].serial);
      end else begin
        entries[index].widen(timeout, prescale);
      end
    end
    return message;
  endfunction

  function int open_waits();
    return waits.size();
  endfunction

  // Fragments that are parked for certain: their series result cannot be known yet.
  function int surely_waiting(longint now);
    int count;
    count = 0;
    foreach (waits[handle]) begin
      cal_frag_series series;
      series = waits[handle].series;
      if (!waits[handle].either && !series.timed_out &&
          now + CAL_FRAG_D_OFFSET < series.expire_min &&
          (!series.first_seen || now < series.first_cycle + CAL_FRAG_D_OFFSET)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Ways of the set that hold a series or a reservation: surely and perhaps.
  function void set_load(int set, longint now, output int sure, output int maybe);
    int held;
    sure  = 0;
    maybe = 0;
    held  = 0;
    foreach (entries[index]) begin
      if (entries[index].set == set) begin
        case (entries[index].occupancy(now, frozen))
          2: sure++;
          1: maybe++;
          default: ;
        endcase
        if (entries[index].presence(now) == 0 && entries[index].reserved(now, frozen) != 0) held++;
      end
    end
    reserved_in_set = held;
  endfunction

  // Freed series leave the list once their entry is no longer reserved. A series with waiting
  // fragments stays, so that a later lookup of its set can bring its freeing forward.
  function void prune(longint now);
    for (int index = entries.size() - 1; index >= 0; index--) begin
      if (now >= entries[index].expire_max) entries[index].timed_out = 1'b1;
      if (entries[index].occupancy(now, frozen) == 0 && entries[index].waiting.size() == 0) begin
        entries.delete(index);
      end
    end
  endfunction

  // A lookup frees every expired series of its set at its D, which comes within the edge margin
  // of D_OFFSET after acceptance, as the freeze also assumes.
  function void free_expired(int set, longint now);
    longint freed;
    freed = now + CAL_FRAG_D_OFFSET + CAL_FRAG_EDGE_MARGIN;
    foreach (entries[index]) begin
      if (entries[index].set == set && now >= entries[index].expire_max &&
          freed < entries[index].free_max) begin
        entries[index].free_max = freed;
      end
    end
  endfunction

  // LOOKUP AT ACCEPTANCE
  function cal_frag_route_t lookup(cal_parse_t parse, int handle, longint now, int set,
                                   int timeout, int prescale);
    cal_frag_route_t route;
    cal_frag_series series;
    cal_exc_e code;
    int start;
    int stop;
    int sure;
    int maybe;
    int found;
    bit last;

    route.kind = FRAG_ROUTE_NONE;
    route.exception = EXC_NONE;
    route.error = "";
    if (!parse.frag.is_fragment) return route;
    if (parse.exception != EXC_NONE && (!parse.frag.is_first || parse.exception == EXC_MAC_ERROR)) begin
      return route;
    end

    // Series lookup
    free_expired(set, now);
    prune(now);
    found = -1;
    foreach (entries[index]) begin
      if (entries[index].key == parse.frag.series && entries[index].scope == parse.frag.vni &&
          entries[index].presence(now) != 0) begin
        found = index;
      end
    end
    start = 8 * int'(parse.frag.offset);
    stop  = start + int'(parse.frag.payload_len);
    last  = !parse.frag.more_fragments;
    if (found >= 0 && entries[found].presence(now) == 1) begin
      series = entries[found];
      // A completed series that may already be gone: an overlap if present, a new series if not
      void'(series.range_check(start, stop, last, parse.frag.is_first, code));
      if (series.complete() && !series.phantom && now + CAL_FRAG_D_OFFSET < series.expire_min &&
          code == EXC_FRAG_OVERLAP && parse.exception == EXC_NONE && !parse.frag.is_first) begin
        set_load(set, now, sure, maybe);
        if (sure + maybe - 1 >= int'(FRAG_WAYS) || open_waits() + 1 >= int'(FRAG_PARK_SLOTS)) begin
          route.error = $sformatf("fragment handle %0d: outcome not decided by the test", handle);
        end
        series = new(set, serial++, now, timeout, prescale);
        series.key = parse.frag.series;
        series.scope = parse.frag.vni;
        series.phantom = 1'b1;
        entries.push_back(series);
        add_wait(series, handle, now, 1'b1);
        route.kind = FRAG_ROUTE_EITHER;
        return route;
      end
      route.error = $sformatf(
          "fragment handle %0d: series %0d looked up near its timeout or freeing", handle,
          series.serial);
    end

    if (found < 0) begin
      set_load(set, now, sure, maybe);
      if (sure >= int'(FRAG_WAYS)) begin
        if (reserved_in_set != 0) reserved_full++;
        if (frozen) frozen_used = now;
        route.kind = parse.exception == EXC_NONE ? FRAG_ROUTE_REFUSED : FRAG_ROUTE_NONE;
        route.exception = EXC_FRAG_SET_FULL;
        return route;
      end
      if (frozen && reserved_in_set != 0) frozen_used = now;
      if (sure + maybe >= int'(FRAG_WAYS)) begin
        route.error = $sformatf("fragment handle %0d: set %0d may or may not be full", handle, set);
      end
      series = new(set, serial++, now, timeout, prescale);
      series.key = parse.frag.series;
      series.scope = parse.frag.vni;
      entries.push_back(series);
    end else begin
      series = entries[found];
    end

    // Ranges
    route.error = {route.error, series.range_check(start, stop, last, parse.frag.is_first, code)};
    if (code == EXC_FRAG_OVERLAP && series.complete() && series.surely_parked() > 0) begin
      overlap_parked++;
    end
    if (code != EXC_NONE) begin
      route.kind = parse.exception == EXC_NONE ? FRAG_ROUTE_REFUSED : FRAG_ROUTE_NONE;
      route.exception = code;
      return route;
    end
    series.record(start, stop, last);

    // First fragment. One with a parser code sets the series result at D and reserves nothing.
    if (parse.frag.is_first) begin
      series.first_seen  = 1'b1;
      series.first_cycle = now;
      if (parse.exception == EXC_NONE) begin
        series.carries_tag = 1'b1;
      end else begin
        series.first_done = now + CAL_FRAG_D_OFFSET;
        series.writeback_min = series.first_done;
      end
      firsts[handle] = series;
      route.kind = FRAG_ROUTE_FIRST;
      return route;
    end

    // Park or leave
    if ((!series.first_seen || now < series.first_cycle + CAL_FRAG_D_OFFSET ||
         series.waiting.size() != 0) && surely_waiting(now) >= int'(FRAG_PARK_SLOTS)) begin
      route.kind = FRAG_ROUTE_REFUSED;
      route.exception = EXC_FRAG_PARK_FULL;
      return route;
    end
    if (open_waits() >= int'(FRAG_PARK_SLOTS)) begin
      route.error = {
        route.error,
        $sformatf("fragment handle %0d: the park pool may or may not be full", handle)
      };
    end
    if (series.first_done >= 0 && series.surely_parked() > 0) queued_behind++;
    add_wait(series, handle, now, 1'b0);
    route.kind = FRAG_ROUTE_WAIT;
    return route;
  endfunction

  function void add_wait(cal_frag_series series, int handle, longint now, bit either);
    cal_frag_wait item;
    item = new();
    item.series = series;
    item.handle = handle;
    item.order = next_order++;
    item.accept_cycle = now;
    item.either = either;
    waits[handle] = item;
    series.waiting.push_back(item.order);
  endfunction

  function void write_back(int handle, cal_frag_result_t result);
    if (firsts.exists(handle)) firsts[handle].result = result;
  endfunction

  // RESULTS
  // Checks a result against the allowed set. timed_out is set for an allowed FRAG_TIMEOUT.
  function string result(int handle, cal_exc_e exception, logic [ACTION_WIDTH-1:0] action,
                         logic [QUEUE_WIDTH-1:0] queue, logic [ACTION_WIDTH-1:0] exception_action,
                         longint now, output bit timed_out);
    cal_frag_wait item;
    cal_frag_series series;
    cal_frag_result_t observed;
    longint known;
    longint previous;
    bit result_allowed;
    bit timeout_allowed;
    string message;

    timed_out = 1'b0;
    previous = last_transfer;
    last_transfer = now;

    // The write-back enters with the first fragment's result, after the result before it left
    if (firsts.exists(handle)) begin
      series = firsts[handle];
      firsts.delete(handle);
      if (!series.carries_tag) return "";
      series.first_done = now;
      series.writeback_min = series.first_cycle + CAL_FRAG_D_OFFSET;
      if (previous > series.writeback_min) series.writeback_min = previous;
      firsts.delete(handle);
      return "";
    end
    if (!waits.exists(handle)) return "";
    item   = waits[handle];
    series = item.series;
    waits.delete(handle);
    foreach (series.waiting[position]) begin
      if (series.waiting[position] == item.order) begin
        series.waiting.delete(position);
        break;
      end
    end
    series.last_done = now;
    observed = '{action: action, queue: queue, exception: exception};

    // Overlap in a series that was still present
    if (item.either && exception == EXC_FRAG_OVERLAP && action == exception_action && queue == 0) begin
      either_overlap++;
      return "";
    end

    // The series result, in acceptance order, only after the first fragment's result and only
    // when the write-back can have come before the series was surely freed
    result_allowed = series.first_seen && !series.phantom && series.first_done >= 0 &&
        series.writeback_min < series.free_max;
    if (result_allowed && observed == series.result) begin
      if (series.waiting.size() != 0 && series.waiting[0] < item.order) begin
        return $sformatf("fragment handle %0d left before an earlier fragment of series %0d",
                         handle, series.serial);
      end
      known = series.first_done >= 0 ? series.first_done : now;
      if (known < item.accept_cycle) known = item.accept_cycle;
      if (now - known > release_max) release_max = now - known;
      if (now - item.accept_cycle > park_max) park_max = now - item.accept_cycle;
      return "";
    end

    // Timeout: never before the series can expire, and only while it may still be parked
    timeout_allowed = now >= series.expire_min;
    if (series.first_seen && series.first_done >= 0) begin
      known = series.first_done + CAL_FRAG_WRITEBACK_SLACK;
      if (known < item.accept_cycle) known = item.accept_cycle;
      if (known + CAL_FRAG_RELEASE_BOUND < series.expire_min) timeout_allowed = 1'b0;
    end
    if (timeout_allowed && exception == EXC_FRAG_TIMEOUT && action == exception_action &&
        queue == 0) begin
      timed_out = 1'b1;
      timeouts_seen++;
      if (series.freed_seen < 0) series.freed_seen = now;
      if (item.either) either_timeout++;
      if (now - item.accept_cycle > park_max) park_max = now - item.accept_cycle;
      if (now - series.sweep_max > timeout_late_max) timeout_late_max = now - series.sweep_max;
      if (sweep_checked && now > series.free_max + CAL_FRAG_TIMEOUT_RELEASE) begin
        return $sformatf(
            "fragment handle %0d of series %0d: FRAG_TIMEOUT %0d cycles after it was surely freed",
            handle, series.serial, now - series.free_max);
      end
      return "";
    end

    message = $sformatf(
        "fragment handle %0d of series %0d: observed exception %0d action 0x%04h queue %0d,",
        handle, series.serial, exception, action, queue);
    if (series.first_seen && !series.phantom && series.first_done < 0) begin
      message = {message, " no series result before the first fragment's result has left"};
    end else if (series.first_seen && !series.phantom && !result_allowed) begin
      message = {
        message,
        $sformatf(
            " series freed by %0d, write-back not before %0d",
            series.free_max,
            series.writeback_min
        )
      };
    end else if (result_allowed) begin
      message = {
        message,
        $sformatf(
            " expected exception %0d action 0x%04h queue %0d",
            series.result.exception,
            series.result.action,
            series.result.queue
        )
      };
    end else begin
      message = {message, " series has no first fragment result"};
    end
    if (timeout_allowed) message = {message, " or FRAG_TIMEOUT"};
    if (item.either) message = {message, " or FRAG_OVERLAP"};
    return message;
  endfunction

endclass
