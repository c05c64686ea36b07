// Traffic model with Zipf flow popularity, on-off bursts and idle gaps.
package cal_traffic_pkg;
  import cal_frame_pkg::*;

  // Running checksum of a trace over gap, flow and 5-tuple, to compare builds
  function automatic longint unsigned trace_checksum(input longint unsigned sum, input int gap,
                                                     input int flow, input cal_frame_t frame);
    /* verilator no_inline_task */
    logic [415:0] record;
    record = {
      32'(gap),
      32'(flow),
      32'(frame.outer.l3),
      frame.outer.src_addr,
      frame.outer.dst_addr,
      frame.outer.protocol,
      frame.outer.src_port,
      frame.outer.dst_port,
      24'd0
    };
    for (int word = 0; word < 13; word++) begin
      sum = (sum ^ 64'(record[32*word+:32])) * 64'h0000_0100_0000_01B3;
    end
    return sum;
  endfunction

  // MODEL PARAMETERS
  typedef struct {
    int  flows;           // flow population
    real zipf_exponent;   // popularity of flow rank k is proportional to k ** -exponent
    int  active_flows;    // flows in their on period at any time
    real same_flow_next;  // chance that the next header repeats the previous flow
    real burst_mean;      // mean on-period length of a flow, in headers
    real link_on_mean;    // mean back-to-back run of headers, in cycles
    real link_off_mean;   // mean idle gap between runs, in cycles
  } cal_traffic_cfg_t;

  // Values and their sources are listed in the verification notes.
  function automatic cal_traffic_cfg_t cal_traffic_default();
    /* verilator no_inline_task */
    cal_traffic_cfg_t cfg;
    cfg.flows = 8192;
    cfg.zipf_exponent = 1.0;
    cfg.active_flows = 128;
    cfg.same_flow_next = 0.44;
    cfg.burst_mean = 22.0;
    cfg.link_on_mean = 31.0;
    cfg.link_off_mean = 9.0;
    return cfg;
  endfunction

  // RANDOM SOURCE
  // Every trace draws from generators of its own, seeded from the test seed alone. The
  // simulator's $urandom stream is shared with the rest of the testbench, so a trace drawn
  // from it changes whenever other stimulus or the scheduling order changes. Flow frames come
  // from a second generator, so the flow sequence does not depend on when a test draws them.
  class cal_random;
    longint unsigned state;

    // splitmix64 spreads small seeds over the whole state
    function new(longint unsigned seed);
      longint unsigned mixed;
      mixed = seed + 64'h9E37_79B9_7F4A_7C15;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      mixed = mixed ^ (mixed >> 31);
      state = mixed == 0 ? 64'd1 : mixed;
    endfunction

    // xorshift64*
    function int unsigned next_word();
      longint unsigned product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function real uniform();
      return real'(next_word()) / 4294967296.0;
    endfunction

    // Uniform integer from 0 to count - 1
    function int below(int count);
      longint unsigned scaled;
      scaled = 64'(next_word()) * 64'(count);
      return int'(scaled >> 32);
    endfunction

    // Geometric count of extra trials with the given mean, at least one.
    function int geometric(real mean);
      int  count;
      real stay;
      stay  = 1.0 - 1.0 / mean;
      count = 1;
      forever begin
        real draw;
        draw = uniform();
        if (draw >= stay || count >= 100000) break;
        count++;
      end
      return count;
    endfunction

    // 64-byte frame on a random outer 5-tuple
    function cal_frame_t frame(int ipv6_percent, int tcp_percent);
      cal_frame_t frame_value;
      bit         ipv6;
      bit         tcp;
      frame_value = default_frame();
      ipv6 = below(100) < ipv6_percent;
      frame_value.outer.l3 = ipv6 ? FRAME_L3_IPV6 : FRAME_L3_IPV4;
      if (frame_value.outer.l3 == FRAME_L3_IPV4) begin
        frame_value.outer.src_addr = {96'd0, 8'd10, 24'(next_word())};
        frame_value.outer.dst_addr = {96'd0, 8'd192, 24'(next_word())};
      end else begin
        frame_value.outer.src_addr = {32'h2001_0db8, next_word(), next_word(), next_word()};
        frame_value.outer.dst_addr = {32'hfd00_0000, next_word(), next_word(), next_word()};
      end
      tcp = below(100) < tcp_percent;
      frame_value.outer.protocol = tcp ? 8'd6 : 8'd17;
      frame_value.outer.src_port = 16'(1024 + below(64512));
      frame_value.outer.dst_port = 16'(1 + below(1023));
      frame_value.frame_len = CAL_FRAME_MIN_LEN;
      return frame_value;
    endfunction

  endclass

  class cal_traffic;
    cal_traffic_cfg_t cfg;
    cal_random        source;
    cal_random        frame_source;
    real              cdf              [];
    int               active           [];
    int               remaining        [];
    int               last_flow;
    int               link_left;

    // Trace statistics
    longint           headers;
    longint           same_as_previous;
    int               last_seen[int];
    int               distances        [$ ];
    int               window_flows     [$ ];
    int               window_seen[int];
    int               window_fill;

    function new(cal_traffic_cfg_t cfg, longint unsigned seed);
      real sum;
      this.cfg = cfg;
      source = new(seed);
      frame_source = new(~seed);
      cdf = new[cfg.flows];
      sum = 0.0;
      for (int rank = 0; rank < cfg.flows; rank++) begin
        sum += 1.0 / ((rank + 1.0) ** cfg.zipf_exponent);
        cdf[rank] = sum;
      end
      for (int rank = 0; rank < cfg.flows; rank++) cdf[rank] /= sum;
      active = new[cfg.active_flows];
      remaining = new[cfg.active_flows];
      foreach (active[slot]) begin
        active[slot] = zipf();
        remaining[slot] = source.geometric(cfg.burst_mean);
      end
      last_flow = -1;
      link_left = source.geometric(cfg.link_on_mean);
      headers = 0;
      same_as_previous = 0;
      window_fill = 0;
    endfunction

    function int zipf();
      real draw;
      int  low;
      int  high;
      draw = source.uniform();
      low  = 0;
      high = cfg.flows - 1;
      while (low < high) begin
        int middle;
        middle = (low + high) / 2;
        if (cdf[middle] < draw) low = middle + 1;
        else high = middle;
      end
      return low;
    endfunction

    // Next flow: repeat the previous one, or pick an active flow. A flow whose on period
    // ends is replaced by a new Zipf draw.
    function int next_flow();
      int slot;
      int flow;
      bit repeat_flow;
      repeat_flow = 1'b0;
      if (last_flow >= 0) repeat_flow = source.uniform() < cfg.same_flow_next;
      if (repeat_flow) begin
        flow = last_flow;
      end else begin
        slot = source.below(cfg.active_flows);
        flow = active[slot];
        remaining[slot]--;
        if (remaining[slot] <= 0) begin
          active[slot] = zipf();
          remaining[slot] = source.geometric(cfg.burst_mean);
        end
      end
      record(flow);
      last_flow = flow;
      return flow;
    endfunction

    // Idle cycles before the next header, from the link on-off source.
    function int next_gap();
      if (link_left > 0) begin
        link_left--;
        return 0;
      end
      link_left = source.geometric(cfg.link_on_mean) - 1;
      return source.geometric(cfg.link_off_mean);
    endfunction

    // STATISTICS
    function void record(int flow);
      if (flow == last_flow) same_as_previous++;
      if (last_seen.exists(flow)) distances.push_back(int'(headers) - last_seen[flow]);
      last_seen[flow]   = int'(headers);
      window_seen[flow] = 1;
      window_fill++;
      if (window_fill == 512) begin
        window_flows.push_back(window_seen.num());
        window_seen.delete();
        window_fill = 0;
      end
      headers++;
    endfunction

    function real same_flow_ratio();
      return headers > 1 ? real'(same_as_previous) / real'(headers - 1) : 0.0;
    endfunction

    function int median_distance();
      int sorted[$];
      sorted = distances;
      sorted.sort();
      return sorted.size() == 0 ? 0 : sorted[sorted.size()/2];
    endfunction

    function int window_flows_p90();
      int sorted[$];
      sorted = window_flows;
      sorted.sort();
      return sorted.size() == 0 ? 0 : sorted[(sorted.size()*9)/10];
    endfunction

    function int distinct_flows();
      return last_seen.num();
    endfunction

  endclass

  // FLOWS WITH FINITE LIFETIMES
  typedef struct {
    real zipf_exponent;   // the k-th largest flow carries a share proportional to k ** -exponent
    int  size_limit;      // largest flow, in headers
    int  on_flows;        // flows sending at once
    real same_flow_next;  // chance that the next header stays on the previous flow
    real burst_mean;      // mean headers of one on period
    int  off_min;         // shortest off period, in headers
    real off_shape;       // Pareto shape of the off period
    real link_on_mean;    // mean back-to-back run of headers, in cycles
    real link_off_mean;   // mean idle gap between runs, in cycles
  } cal_flow_trace_cfg_t;

  // Values and their sources are listed in the verification notes.
  function automatic cal_flow_trace_cfg_t cal_flow_trace_default();
    /* verilator no_inline_task */
    cal_flow_trace_cfg_t cfg;
    cfg.zipf_exponent = 1.0;
    cfg.size_limit = 1000000;
    cfg.on_flows = 3;
    cfg.same_flow_next = 0.2;
    cfg.burst_mean = 16.0;
    cfg.off_min = 32;
    cfg.off_shape = 1.5;
    cfg.link_on_mean = 31.0;
    cfg.link_off_mean = 9.0;
    return cfg;
  endfunction

  typedef struct {
    longint due;
    int     flow;
  } cal_flow_return_t;

  // Every flow gets a fresh identifier, so a flow that ends is never seen again. A flow sends
  // in on periods while it holds one of the on slots, and rests off the link in between.
  class cal_flow_trace;
    cal_flow_trace_cfg_t cfg;
    cal_random           source;
    cal_random           frame_source;
    int                  slots         [];
    int                  remaining     [int];
    int                  burst_left    [int];
    cal_flow_return_t    resting       [$];
    int                  next_id;
    int                  last_slot;
    int                  last_flow;
    int                  ended;            // flow that sent its last header, or -1
    int                  link_left;

    // Trace statistics
    longint              headers;
    longint              last_seen     [int];
    int                  flow_headers  [int];
    int                  distances     [$];
    int                  window_flows  [$];
    int                  window_seen   [int];
    int                  window_fill;

    function new(cal_flow_trace_cfg_t cfg, longint unsigned seed);
      this.cfg = cfg;
      source = new(seed);
      frame_source = new(~seed);
      next_id = 0;
      headers = 0;
      window_fill = 0;
      last_slot = -1;
      last_flow = -1;
      ended = -1;
      slots = new[cfg.on_flows];
      foreach (slots[slot]) slots[slot] = new_flow();
      link_left = source.geometric(cfg.link_on_mean);
    endfunction

    // Flow size: P(size >= n) = n ** (-1 / exponent), which is Zipf's law over flow ranks.
    function int flow_size();
      real draw;
      real size;
      draw = 1.0 - source.uniform();
      size = (1.0 / draw) ** cfg.zipf_exponent;
      return size >= real'(cfg.size_limit) ? cfg.size_limit : int'($floor(size));
    endfunction

    function int burst(int flow);
      int length;
      length = source.geometric(cfg.burst_mean);
      return length < remaining[flow] ? length : remaining[flow];
    endfunction

    function int off_period();
      real length;
      length = real'(cfg.off_min) * ((1.0 - source.uniform()) ** (-1.0 / cfg.off_shape));
      return length >= 1.0e9 ? 1000000000 : int'($floor(length));
    endfunction

    function int new_flow();
      int flow;
      flow = next_id++;
      remaining[flow] = flow_size();
      burst_left[flow] = burst(flow);
      return flow;
    endfunction

    // A resting flow whose off period is over takes the free slot before a new flow does.
    function int refill();
      cal_flow_return_t item;
      if (resting.size() != 0 && resting[0].due <= headers) begin
        item = resting.pop_front();
        burst_left[item.flow] = burst(item.flow);
        return item.flow;
      end
      return new_flow();
    endfunction

    function void rest(int flow);
      cal_flow_return_t item;
      int low;
      int high;
      item.due  = headers + off_period();
      item.flow = flow;
      low = 0;
      high = resting.size();
      while (low < high) begin
        int middle;
        middle = (low + high) / 2;
        if (resting[middle].due <= item.due) low = middle + 1;
        else high = middle;
      end
      resting.insert(low, item);
    endfunction

    function int next_flow();
      int slot;
      int flow;
      bit stay;

      // Draw only when the previous flow still holds its slot, and never inside a && term.
      // A build without coverage was seen to make such a call even when the left side was
      // false, which shifted the whole stream.
      stay = 1'b0;
      if (last_slot >= 0 && slots[last_slot] == last_flow) begin
        stay = source.uniform() < cfg.same_flow_next;
      end
      if (stay) begin
        slot = last_slot;
      end else begin
        slot = source.below(cfg.on_flows);
      end
      flow = slots[slot];
      record(flow);
      ended = -1;
      remaining[flow]--;
      burst_left[flow]--;

      // End of the flow or of its on period
      if (remaining[flow] == 0) begin
        remaining.delete(flow);
        burst_left.delete(flow);
        ended = flow;
        slots[slot] = refill();
      end else if (burst_left[flow] == 0) begin
        rest(flow);
        slots[slot] = refill();
      end

      last_slot = slot;
      last_flow = flow;
      return flow;
    endfunction

    function int next_gap();
      if (link_left > 0) begin
        link_left--;
        return 0;
      end
      link_left = source.geometric(cfg.link_on_mean) - 1;
      return source.geometric(cfg.link_off_mean);
    endfunction

    // STATISTICS
    function void record(int flow);
      if (last_seen.exists(flow)) distances.push_back(int'(headers - last_seen[flow]));
      last_seen[flow] = headers;
      if (flow_headers.exists(flow)) flow_headers[flow]++;
      else flow_headers[flow] = 1;
      window_seen[flow] = 1;
      window_fill++;
      if (window_fill == 512) begin
        window_flows.push_back(window_seen.num());
        window_seen.delete();
        window_fill = 0;
      end
      headers++;
    endfunction

    // Share of inter-arrival distances of at most the given number of headers.
    function real distance_cdf(int limit);
      int count;
      count = 0;
      foreach (distances[index]) if (distances[index] <= limit) count++;
      return distances.size() == 0 ? 0.0 : real'(count) / real'(distances.size());
    endfunction

    function int median_distance();
      int sorted[$];
      sorted = distances;
      sorted.sort();
      return sorted.size() == 0 ? 0 : sorted[sorted.size()/2];
    endfunction

    function int window_flows_p90();
      int sorted[$];
      sorted = window_flows;
      sorted.sort();
      return sorted.size() == 0 ? 0 : sorted[(sorted.size()*9)/10];
    endfunction

    function int distinct_flows();
      return flow_headers.num();
    endfunction

    // Share of flows with at most the given number of headers in the trace.
    function real flow_share_up_to(int limit);
      int count;
      count = 0;
      foreach (flow_headers[flow]) if (flow_headers[flow] <= limit) count++;
      return flow_headers.num() == 0 ? 0.0 : real'(count) / real'(flow_headers.num());
    endfunction

    // Share of headers that belong to flows longer than the given number of headers.
    function real header_share_above(int limit);
      longint count;
      count = 0;
      foreach (flow_headers[flow]) if (flow_headers[flow] > limit) count += flow_headers[flow];
      return headers == 0 ? 0.0 : real'(count) / real'(headers);
    endfunction

  endclass

endpackage
