// ZIPF TRACE OVER THE CACHE CAPACITY
cal_frame_t capacity_trace_frames[int];

// Every counter read of this test goes through here.
task automatic capacity_counters(output longint unsigned counts[NUM_COUNTERS]);
  read_counters(counts);
endtask

function automatic cal_frame_t capacity_trace_frame(input cal_flow_trace trace, input int flow);
  if (!capacity_trace_frames.exists(flow)) begin
    capacity_trace_frames[flow] = trace.frame_source.frame(30, 70);
  end
  return capacity_trace_frames[flow];
endfunction

function automatic int model_valid_ways();
  int count;
  count = 0;
  for (int set = 0; set < CACHE_SETS; set++) begin
    for (int way = 0; way < CACHE_WAYS; way++) if (model.way_valid[set][way]) count++;
  end
  return count;
endfunction

function automatic real ratio(input longint unsigned part,
                                       input longint unsigned whole);
  return whole == 0 ? 0.0 : real'(part) / real'(whole);
endfunction

function automatic void check_range(input string name, input real value, input real low,
                                       input real high);
  check(value >= low && value <= high, $sformatf(
        "trace %s %0.3f outside %0.3f to %0.3f", name, value, low, high));
endfunction

task automatic test_zipf_capacity();
  cal_flow_trace   trace;
  cal_frame_t      rule_frames   [           $];
  longint unsigned counts        [NUM_COUNTERS];
  longint unsigned at_fill       [NUM_COUNTERS];
  int              headers;
  int              ready_percent;
  int              fill_header;
  bit              full_size;
  longint unsigned lookups;
  longint unsigned lookups_after;
  real             hit_ratio;
  real             hit_ratio_after;
  longint unsigned checksum;
  if (!$value$plusargs("headers=%d", headers)) headers = 200000;
  if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 85;
  full_size = headers >= 200000;

  // The RSS key, the rule picks and the padding bytes still come from $urandom. The process
  // is reseeded from the test seed so that they, too, are the same in every build.
  process::self().srandom(int'(test_seed()));
  trace = new(cal_flow_trace_default(), test_seed());
  setup_engine();
  load_masks(NUM_GROUPS);

  // Rules from the first flows of the trace
  for (int flow = 0; flow < 1024; flow++)
    rule_frames.push_back(capacity_trace_frame(trace, flow));
  rules_from_frames(rule_frames, NUM_GROUPS, 256, 0);
  drain();
  clear_counters();

  // Trace
  u_res.set_ready_percent(ready_percent);
  fill_header = -1;
  checksum = 64'hCBF2_9CE4_8422_2325;
  foreach (at_fill[index]) at_fill[index] = 0;
  for (int index = 0; index < headers; index++) begin
    int         gap;
    int         flow;
    cal_frame_t frame;
    gap = trace.next_gap();
    flow = trace.next_flow();
    frame = capacity_trace_frame(trace, flow);
    checksum = trace_checksum(checksum, gap, flow, frame);
    if (index == 999) measure("trace_checksum_1000", $sformatf("%016h", checksum));
    send_frame(frame, 0, gap);
    if (trace.ended >= 0) capacity_trace_frames.delete(trace.ended);

    // The engine is drained once at the fill point so that the counters split the trace
    // exactly between the headers before and after it.
    if (fill_header < 0 && index % 64 == 63 && model_valid_ways() == CACHE_SETS * CACHE_WAYS)
    begin
      drain();
      fill_header = index + 1;
      check_counters("zipf capacity at fill", 1'b1);
      capacity_counters(at_fill);
      $display("zipf capacity: cache full after %0d headers", fill_header);
    end
    if (index % 20000 == 19999) $display("zipf capacity: %0d headers sent", index + 1);
  end
  drain();
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("zipf capacity", 1'b1);

  // Figures
  capacity_counters(counts);
  lookups = counts[COUNT_HIT] + counts[COUNT_MISS];
  lookups_after = lookups - at_fill[COUNT_HIT] - at_fill[COUNT_MISS];
  hit_ratio = ratio(counts[COUNT_HIT], lookups);
  hit_ratio_after = ratio(counts[COUNT_HIT] - at_fill[COUNT_HIT], lookups_after);
  measure("trace_checksum", $sformatf("%016h", checksum));
  measure("headers", $sformatf("%0d", counts[COUNT_HEADER]));
  measure("hit_ratio", $sformatf("%0.4f", hit_ratio));
  measure("model_hit_ratio", $sformatf(
          "%0.4f",
          ratio(
              model.counts[COUNT_HIT], model.counts[COUNT_HIT] + model.counts[COUNT_MISS]
          )));
  measure("cache_full_header", $sformatf("%0d", fill_header));
  measure("hit_ratio_after_fill", fill_header < 0 ? "none" : $sformatf("%0.4f", hit_ratio_after));
  measure("lookups_after_fill", $sformatf("%0d", fill_header < 0 ? 0 : lookups_after));
  measure("evictions", $sformatf("%0d", counts[COUNT_EVICT]));
  measure("merges", $sformatf("%0d", counts[COUNT_MERGE]));
  measure("searches", $sformatf("%0d", counts[COUNT_SEARCH]));
  measure("probes_per_search", $sformatf(
          "%0.2f", ratio(counts[COUNT_PROBE], counts[COUNT_SEARCH])));
  measure("input_stall_cycles", $sformatf("%0d", counts[COUNT_STALL]));
  measure("traffic_distance_cdf_1", $sformatf("%0.3f", trace.distance_cdf(1)));
  measure("traffic_distance_cdf_5", $sformatf("%0.3f", trace.distance_cdf(5)));
  measure("traffic_median_distance", $sformatf("%0d", trace.median_distance()));
  measure("traffic_flows_per_512_p90", $sformatf("%0d", trace.window_flows_p90()));
  measure("traffic_distinct_flows", $sformatf("%0d", trace.distinct_flows()));
  measure("traffic_flows_up_to_4", $sformatf("%0.3f", trace.flow_share_up_to(4)));
  measure("traffic_flows_up_to_64", $sformatf("%0.3f", trace.flow_share_up_to(64)));
  measure("traffic_headers_in_flows_above_100", $sformatf(
          "%0.3f", trace.header_share_above(100)));

  // Trace statistics against the reference ranges
  check_range("F(1)", trace.distance_cdf(1), 0.40, 0.48);
  check_range("F(5)", trace.distance_cdf(5), 0.77, 0.85);
  check_range("flows per 512 headers, 90th percentile", real'(trace.window_flows_p90()),
                 30.0, 400.0);
  check_range("share of flows up to 64 headers", trace.flow_share_up_to(64), 0.95, 1.0);
  check_range("share of flows up to 4 headers", trace.flow_share_up_to(4), 0.20, 0.90);
  check_range("share of headers in flows above 100", trace.header_share_above(100), 0.50,
                 1.0);

  // Capacity, on the full-size trace only
  if (full_size) begin
    check(trace.distinct_flows() >= 4 * CACHE_SETS * CACHE_WAYS, $sformatf(
          "trace touches %0d flows, fewer than four times the cache", trace.distinct_flows()));
    check(fill_header >= 0 && 2 * fill_header < headers, $sformatf(
          "cache full after %0d of %0d headers", fill_header, headers));
  end

  check(hit_ratio >= 0.90, $sformatf("hit ratio %0.4f below the 0.90 target", hit_ratio));
endtask
