// ZIPF TRAFFIC ON A COLD CACHE
cal_frame_t traffic_flows[int];

function automatic cal_frame_t traffic_frame(input cal_traffic traffic, input int flow);
  if (!traffic_flows.exists(flow)) traffic_flows[flow] = traffic.frame_source.frame(30, 70);
  return traffic_flows[flow];
endfunction

task automatic test_zipf_order();
  cal_traffic      traffic;
  cal_frame_t      rule_frames   [           $];
  longint unsigned counts        [NUM_COUNTERS];
  int              headers;
  int              ready_percent;
  real             hit_ratio;
  real             model_ratio;
  if (!$value$plusargs("headers=%d", headers)) headers = 20000;
  if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 85;
  process::self().srandom(int'(test_seed()));
  traffic = new(cal_traffic_default(), test_seed());
  setup_engine();
  load_masks(NUM_GROUPS);

  // Rules drawn from popular and unpopular flows alike
  for (int index = 0; index < 256; index++)
    rule_frames.push_back(traffic_frame(traffic, traffic.zipf()));
  rules_from_frames(rule_frames, NUM_GROUPS, 256, 0);
  drain();
  clear_counters();

  u_res.set_ready_percent(ready_percent);
  for (int index = 0; index < headers; index++) begin
    int gap;
    gap = traffic.next_gap();
    send_frame(traffic_frame(traffic, traffic.next_flow()), 0, gap);
  end
  drain();
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("zipf", 1'b1);

  read_counters(counts);
  hit_ratio = real'(counts[COUNT_HIT]) / real'(counts[COUNT_HIT] + counts[COUNT_MISS]);
  model_ratio = real'(model.counts[COUNT_HIT]) / real'(model.counts[COUNT_HIT] + model.counts[COUNT_MISS]);
  measure("hit_ratio", $sformatf("%0.4f", hit_ratio));
  measure("model_hit_ratio", $sformatf("%0.4f", model_ratio));
  measure("merges", $sformatf("%0d", counts[COUNT_MERGE]));
  measure("searches", $sformatf("%0d", counts[COUNT_SEARCH]));
  measure("probes_per_search", $sformatf(
          "%0.2f",
          counts[COUNT_SEARCH] == 0 ? 0.0 : real'(counts[COUNT_PROBE]) / real'(counts[COUNT_SEARCH])
          ));
  measure("input_stall_cycles", $sformatf("%0d", counts[COUNT_STALL]));
  measure("headers", $sformatf("%0d", counts[COUNT_HEADER]));
  measure("traffic_same_flow_next", $sformatf("%0.3f", traffic.same_flow_ratio()));
  measure("traffic_median_distance", $sformatf("%0d", traffic.median_distance()));
  measure("traffic_flows_per_512_p90", $sformatf("%0d", traffic.window_flows_p90()));
  measure("traffic_distinct_flows", $sformatf("%0d", traffic.distinct_flows()));
  check(hit_ratio >= 0.90, $sformatf("hit ratio %0.4f below the 0.90 target", hit_ratio));
endtask
