// FRAGMENT SERIES
localparam int FragQuietWays = 2;  // series picked only into sets with room to spare
localparam int FragParkBudget = 56;  // fragments kept waiting, below the 64 park slots

int frag_next_id = 1;
bit frag_short = 1'b0;  // cut empty and short pieces as well

// Sets of series chosen but perhaps not yet seen by the model, held until the given header
int frag_claim_set[int];
longint frag_claim_until[int];
int frag_claim_next = 0;

function automatic int frag_claim(input int set);
  frag_claim_set[frag_claim_next] = set;
  frag_claim_until[frag_claim_next] = 64'h7FFF_FFFF_FFFF_FFFF;
  return frag_claim_next++;
endfunction

// Releases a claim once every header queued so far has been accepted.
function automatic void frag_unclaim(input int claim);
  frag_claim_until[claim] = sequence_number + u_hdr.pending();
endfunction

function automatic int frag_claimed(input int set);
  int count;
  int done[$];
  count = 0;
  foreach (frag_claim_set[claim]) begin
    if (frag_claim_until[claim] <= sequence_number) done.push_back(claim);
    else if (frag_claim_set[claim] == set) count++;
  end
  foreach (done[index]) begin
    frag_claim_set.delete(done[index]);
    frag_claim_until.delete(done[index]);
  end
  return count;
endfunction

function automatic void frag_unclaim_all();
  foreach (frag_claim_set[claim]) frag_unclaim(claim);
endfunction

// One datagram split into pieces, each with its byte offset in 8-byte units
typedef struct {
  cal_frame_t frame;
  bit         inner;
  int         port;
  int         set;
  int         claim;
  int         offsets[$];
  int         payloads[$];
} frag_datagram_t;

task automatic frag_setup(input int prescale, input int timeout);
  setup_engine();
  reg_set(REG_FRAG_PRESCALE, prescale);
  reg_set(REG_FRAG_TIMEOUT, timeout);
endtask

// Series lifetime in cycles, with one tick and the model margin on top.
function automatic longint frag_lifetime();
  return (longint'(model.frag_timeout) + 3) * (longint'(model.frag_prescale) + 1) +
      2 * CAL_FRAG_EDGE_MARGIN;
endfunction

// One piece with exactly the given payload. A piece shorter than the minimum frame is padded,
// and its IP length is then set back so that the padding is not payload.
function automatic cal_bytes_t frag_piece(input cal_frame_t frame, input bit inner,
                                          input int offset, input int payload, input bit more);
  cal_frame_t       piece;
  cal_frame_level_t level;
  cal_bytes_t       bytes;
  int               start;
  piece = fragment_frame(frame, inner, offset, payload, more);
  bytes = build(piece);
  if (bytes.size() > piece.frame_len) begin
    level = inner ? piece.inner : piece.outer;
    start = fragment_l3_start(piece, inner);
    if (level.l3 == FRAME_L3_IPV4) set16(bytes, start + 2, 16'(ip_header_len(level) + payload));
    else set16(bytes, start + 4, 16'(ip_header_len(level) - 40 + payload));
  end
  return bytes;
endfunction

function automatic cal_bytes_t frag_bytes(input frag_datagram_t datagram, input int piece);
  return frag_piece(datagram.frame, datagram.inner, datagram.offsets[piece],
                    datagram.payloads[piece], piece != datagram.offsets.size() - 1);
endfunction

function automatic cal_frag_info_t frag_info(input cal_frame_t frame, input bit inner,
                                             input int port);
  cal_bytes_t bytes;
  bytes = build(fragment_frame(frame, inner, 8, 48, 1'b1));
  return model.parse(window(bytes), bytes.size(), 1'b0, PORT_WIDTH'(port)).frag;
endfunction

// Draws fragment IDs until the series lands in a set with room; returns the set.
function automatic int frag_place(inout cal_frame_t frame, input bit inner, input int port,
                                  input int room);
  cal_frag_info_t info;
  int sure;
  int maybe;
  int set;
  forever begin
    cal_frame_level_t level;
    level = inner ? frame.inner : frame.outer;
    level.fragment_id = 32'(frag_next_id);
    frag_next_id++;
    if (inner) frame.inner = level;
    else frame.outer = level;
    info = frag_info(frame, inner, port);
    if (!info.is_fragment) return -1;
    set = model.frag_set(info.series);
    model.frag.set_load(set, cycle, sure, maybe);
    sure += frag_claimed(set);
    if (sure + maybe <= room) return set;
  end
endfunction

// Draws a fragment ID that puts the datagram's series in the given set.
function automatic frag_datagram_t frag_in_set(input frag_datagram_t datagram, input int set);
  do begin
    cal_frame_level_t level;
    level = datagram.frame.outer;
    level.fragment_id = 32'(frag_next_id);
    frag_next_id++;
    datagram.frame.outer = level;
  end while (model.frag_set(frag_info(datagram.frame, 1'b0, 0).series) != set);
  return datagram;
endfunction

// Length of a short piece in 8-byte units: empty, below the 48 bytes of a full piece, or full.
function automatic int frag_short_units();
  int draw;
  draw = $urandom_range(99);
  if (draw < 25) return 0;
  if (draw < 60) return $urandom_range(5, 1);
  return $urandom_range(20, 6);
endfunction

// Splits a datagram into pieces of 48 to 160 bytes, or with frag_short of 0 to 160 bytes.
// The last one need not be a multiple of 8.
function automatic frag_datagram_t frag_split(input cal_frame_t frame, input bit inner,
                                              input int port, input int pieces);
  frag_datagram_t datagram;
  int offset;
  datagram.frame = frame;
  datagram.inner = inner;
  datagram.port = port;
  datagram.set = frag_place(datagram.frame, inner, port, FragQuietWays);
  datagram.claim = frag_claim(datagram.set);
  offset = 0;
  for (int piece = 0; piece < pieces; piece++) begin
    int payload;
    if (frag_short && (piece == pieces - 1)) payload = $urandom_range(47, 0);
    else if (frag_short) payload = 8 * frag_short_units();
    else if (piece == pieces - 1) payload = $urandom_range(160, 48);
    else payload = 8 * $urandom_range(20, 6);
    datagram.offsets.push_back(offset);
    datagram.payloads.push_back(payload);
    offset += payload / 8;
  end
  return datagram;
endfunction

task automatic frag_send(input frag_datagram_t datagram, input int piece, input int gap);
  send(frag_bytes(datagram, piece), datagram.port, gap);
endtask

function automatic void frag_shuffle(inout int order[$]);
  for (int index = order.size() - 1; index > 0; index--) begin
    int other;
    int value;
    other = $urandom_range(index);
    value = order[index];
    order[index] = order[other];
    order[other] = value;
  end
endfunction

// Waits until the model has accepted every queued header and no more than limit wait.
task automatic frag_wait_room(input int limit);
  while (model.frag.open_waits() + u_hdr.pending() > limit) @(posedge clk);
endtask

// Waits until every queued header has been accepted and returns that cycle.
task automatic frag_accepted(output longint accepted);
  while (u_hdr.pending() != 0) @(posedge clk);
  accepted = cycle;
endtask

task automatic frag_report();
  measure("frag_park_to_result_max", $sformatf("%0d", model.frag.park_max));
  measure("frag_release_max", $sformatf("%0d", model.frag.release_max));
  measure("frag_timeouts", $sformatf("%0d", model.frag.timeouts_seen));
endtask

task automatic frag_finish(input string phase);
  u_res.set_hold(1'b0);
  drain();
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters(phase, 1'b1);
  frag_report();
endtask

// Rules from the keys of unfragmented frames of the given flows.
task automatic frag_rules(input cal_frame_t frames[$], input int count);
  load_masks(NUM_GROUPS);
  rules_from_frames(frames, NUM_GROUPS, count, 0);
  drain();
endtask

// SHUFFLED SERIES WITH DUPLICATES, OVERLAPS, LOSSES AND TIMEOUTS
typedef enum int {
  FRAG_KIND_PLAIN,
  FRAG_KIND_DUPLICATE,
  FRAG_KIND_OVERLAP,
  FRAG_KIND_LOSS,
  FRAG_KIND_LATE_FIRST
} frag_kind_e;

// Headers of several streams, sent interleaved at random with each stream kept in order
cal_bytes_t frag_batch_bytes[$];
int         frag_batch_port [$];
int         frag_batch_stream[$];

function automatic void frag_batch_add(input cal_bytes_t bytes, input int port, input int stream,
                                       input int position = -1);
  if (position < 0) begin
    frag_batch_bytes.push_back(bytes);
    frag_batch_port.push_back(port);
    frag_batch_stream.push_back(stream);
  end else begin
    frag_batch_bytes.insert(position, bytes);
    frag_batch_port.insert(position, port);
    frag_batch_stream.insert(position, stream);
  end
endfunction

task automatic frag_batch_send(input int max_gap);
  int slots[$];
  int next [int];
  foreach (frag_batch_stream[index]) begin
    slots.push_back(frag_batch_stream[index]);
    if (!next.exists(frag_batch_stream[index])) next[frag_batch_stream[index]] = index;
  end
  frag_shuffle(slots);
  foreach (slots[slot]) begin
    int index;
    index = next[slots[slot]];
    send(frag_batch_bytes[index], frag_batch_port[index], $urandom_range(max_gap));
    index++;
    while (index < frag_batch_stream.size() && frag_batch_stream[index] != slots[slot]) index++;
    next[slots[slot]] = index;
  end
  frag_batch_bytes.delete();
  frag_batch_port.delete();
  frag_batch_stream.delete();
endtask

// With short pieces an overlapping piece lies inside a sent piece of 16 bytes or more, so that
// it never spans an empty range alone. Without such a piece the last choice stands.
function automatic void frag_overlap_target(input frag_datagram_t datagram, input int order[$],
                                           inout int position, inout int piece);
  for (int candidate = 0; candidate < order.size() - 1; candidate++) begin
    if (datagram.payloads[order[candidate]] >= 16) begin
      position = candidate;
      piece = order[candidate];
      return;
    end
  end
endfunction

// With short pieces a non-empty piece goes last. A datagram can then complete only with its last
// piece sent, and no empty piece finds a series that may already have been freed.
function automatic void frag_last_full(input frag_datagram_t datagram, inout int order[$]);
  for (int position = order.size() - 1; position >= 0; position--) begin
    if (datagram.payloads[order[position]] != 0) begin
      int piece;
      piece = order[position];
      order.delete(position);
      order.push_back(piece);
      return;
    end
  end
endfunction

task automatic test_frag_series();
  cal_frame_t     flows[$];
  frag_datagram_t late [$];
  int             batches;
  int             sent;
  int             kinds[5];
  if (!$value$plusargs("batches=%d", batches)) batches = 24;
  frag_short = $test$plusargs("short_pieces");
  frag_setup(15, 200);
  for (int index = 0; index < 48; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 48);
  clear_counters();
  u_res.set_ready_percent(80);
  sent = 0;

  for (int batch = 0; batch < batches; batch++) begin
    longint start;

    // First fragments held back by the last batch, now past their series' lifetime
    foreach (late[index]) frag_batch_add(frag_bytes(late[index], 0), 0, 100 + index);
    late.delete();

    for (int index = 0; index < 7; index++) begin
      frag_datagram_t datagram;
      int             order     [$];
      int             stream_start;
      int             stream_end;
      frag_kind_e     kind;
      datagram = frag_split(flows[$urandom_range(flows.size()-1)], 1'b0, 0, $urandom_range(6, 3));
      kind = frag_kind_e'($urandom_range(4));
      kinds[kind]++;
      for (int piece = 0; piece < datagram.offsets.size(); piece++) order.push_back(piece);
      frag_shuffle(order);

      // Lost pieces and held-back first fragments
      if (kind == FRAG_KIND_LOSS) order.delete($urandom_range(order.size() - 1));
      if (kind == FRAG_KIND_LATE_FIRST) begin
        foreach (order[position]) begin
          if (order[position] == 0) begin
            order.delete(position);
            break;
          end
        end
        late.push_back(datagram);
      end
      if (frag_short) frag_last_full(datagram, order);
      stream_start = frag_batch_bytes.size();
      foreach (order[position]) frag_batch_add(frag_bytes(datagram, order[position]), 0, index);
      stream_end = frag_batch_bytes.size();

      // A duplicate or an overlapping piece follows a piece already sent, before the last one
      if ((kind == FRAG_KIND_DUPLICATE || kind == FRAG_KIND_OVERLAP) && order.size() > 1) begin
        int position;
        int piece;
        cal_bytes_t bytes;
        position = $urandom_range(order.size() - 2);
        piece = order[position];
        if (frag_short && kind == FRAG_KIND_OVERLAP) frag_overlap_target(datagram, order, position, piece);
        if (kind == FRAG_KIND_DUPLICATE) begin
          bytes = frag_bytes(datagram, piece);
        end else if (frag_short) begin
          bytes = frag_piece(datagram.frame, 1'b0, datagram.offsets[piece] + 1, 8, 1'b1);
        end else begin
          bytes = build(fragment_frame(datagram.frame, 1'b0, datagram.offsets[piece] + 1, 48, 1'b1));
        end
        frag_batch_add(bytes, 0, index,
                       $urandom_range(stream_end - 1, stream_start + position + 1));
      end
    end

    sent += frag_batch_bytes.size();
    frag_batch_send(3);
    frag_accepted(start);
    frag_unclaim_all();
    drain();

    // Every series of this batch expires before the next one starts
    while (cycle < start + frag_lifetime()) @(posedge clk);
  end
  foreach (late[index]) begin
    frag_send(late[index], 0, 0);
    sent++;
  end
  frag_finish("frag_series");
  measure("frag_headers_sent", $sformatf("%0d", sent));
  measure("frag_kinds", $sformatf(
          "plain %0d duplicate %0d overlap %0d loss %0d late_first %0d",
          kinds[0], kinds[1], kinds[2], kinds[3], kinds[4]));
  check(model.frag.timeouts_seen > 0, "no fragment timed out");
endtask

// SERIES TIMEOUT WHILE THE FIRST FRAGMENT IS IN THE MISS TRACKER
task automatic test_frag_miss_timeout();
  cal_frame_t     flows    [$];
  frag_datagram_t datagrams[$];
  longint         start;
  longint         renewed;
  int             waited;
  frag_setup(15, 100);
  for (int index = 0; index < 32; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 64);
  clear_counters();

  // Three series with the result port held: two pieces parked, then the first fragment, a miss.
  // A MAC error frame goes first and fills the port register, so the misses stay in the tracker.
  u_res.set_hold(1'b1);
  send(build(flows[31]), 0, 0, -1, 1'b1);
  for (int index = 0; index < 3; index++) begin
    frag_datagram_t datagram;
    datagram = frag_split(flows[index], 1'b0, 0, 4);
    frag_send(datagram, 1, 0);
    frag_send(datagram, 2, 0);
    frag_send(datagram, 0, 0);
    datagrams.push_back(datagram);
  end
  frag_accepted(start);
  while (cycle < start + frag_lifetime() + 200) @(posedge clk);

  // The last piece of the first two finds its series expired and starts a new one.
  // The third series is left to the sweep.
  frag_send(datagrams[0], 3, 0);
  frag_send(datagrams[1], 3, 0);
  frag_accepted(renewed);
  wait_cycles(200);
  u_res.set_hold(1'b0);

  // Only the two new pieces stay parked. The old first fragments' write-backs were late, so
  // a piece that leaves now took a stale write-back.
  waited = 0;
  while (model.outstanding > 2 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(100);
  check(model.outstanding == 2, $sformatf(
        "%0d headers open after the release, expected the 2 new pieces", model.outstanding));

  // A repeated first fragment, well inside the new lifetime, gives the new series its result
  check(cycle < renewed + frag_lifetime() / 2, "new series too close to its timeout");
  frag_send(datagrams[0], 0, 0);
  frag_send(datagrams[1], 0, 0);
  frag_unclaim_all();
  drain();
  while (cycle < start + 3 * frag_lifetime()) @(posedge clk);
  frag_finish("frag_miss_timeout");
  check(model.frag.timeouts_seen == 6, $sformatf(
        "%0d fragments timed out, 6 parked in expired series", model.frag.timeouts_seen));
endtask

// DENSE STREAM WITH LATER FRAGMENTS FIRST
task automatic test_frag_dense();
  cal_frame_t     flows      [$];
  frag_datagram_t active     [$];
  int             next_piece [$];
  int             datagrams;
  int             started;
  if (!$value$plusargs("datagrams=%d", datagrams)) datagrams = 400;
  frag_setup(383, 1000);
  for (int index = 0; index < 64; index++) flows.push_back(random_frame(40, 60));
  frag_rules(flows, 64);
  clear_counters();
  u_res.set_ready_percent(100);

  // Up to four series interleaved back to back, each sent from its last piece down to the first
  started = 0;
  while (started < datagrams || active.size() != 0) begin
    int position;
    while (active.size() < 4 && started < datagrams) begin
      frag_datagram_t datagram;
      frag_wait_room(FragParkBudget - 6);
      datagram = frag_split(flows[$urandom_range(flows.size()-1)], 1'b0, 0, $urandom_range(6, 3));
      active.push_back(datagram);
      next_piece.push_back(datagram.offsets.size() - 1);
      started++;
    end
    position = $urandom_range(active.size() - 1);
    frag_send(active[position], next_piece[position], 0);
    next_piece[position]--;
    if (next_piece[position] < 0) begin
      frag_unclaim(active[position].claim);
      active.delete(position);
      next_piece.delete(position);
    end
  end
  frag_finish("frag_dense");
  check(model.frag.release_max <= CAL_FRAG_RELEASE_BOUND, $sformatf(
        "parked fragment released %0d cycles after its first fragment's result",
        model.frag.release_max));
  measure("frag_datagrams", $sformatf("%0d", datagrams));
endtask

// FRAGMENTS IN ZIPF TRAFFIC
task automatic test_frag_zipf();
  cal_traffic traffic;
  cal_frame_t rule_frames[$];
  cal_bytes_t pieces     [$];
  int         claims     [$];
  int         headers;
  int         series;
  if (!$value$plusargs("headers=%d", headers)) headers = 8000;
  traffic = new(cal_traffic_default(), test_seed());
  frag_setup(383, 1000);
  load_masks(NUM_GROUPS);
  for (int index = 0; index < 256; index++)
    rule_frames.push_back(traffic_frame(traffic, traffic.zipf()));
  rules_from_frames(rule_frames, NUM_GROUPS, 256, 0);
  drain();
  clear_counters();
  u_res.set_ready_percent(85);

  // Some headers of a flow go out as a fragmented datagram, spread over the next headers
  series = 0;
  for (int index = 0; index < headers; index++) begin
    int gap;
    int flow;
    int draw;
    gap  = traffic.next_gap();
    flow = traffic.next_flow();
    draw = $urandom_range(99);
    if ((draw < 6) && (pieces.size() < 12)) begin
      frag_datagram_t datagram;
      int order[$];
      frag_wait_room(FragParkBudget - 8);
      datagram = frag_split(traffic_frame(traffic, flow), 1'b0, 0, $urandom_range(4, 2));
      claims.push_back(datagram.claim);
      for (int piece = 0; piece < datagram.offsets.size(); piece++) order.push_back(piece);
      frag_shuffle(order);
      foreach (order[position]) pieces.push_back(frag_bytes(datagram, order[position]));
      series++;
    end else begin
      send_frame(traffic_frame(traffic, flow), 0, gap);
    end
    if (pieces.size() != 0) begin
      if ($urandom_range(99) < 25) begin
        send(pieces.pop_front(), 0, 0);
        if (pieces.size() == 0) begin
          foreach (claims[claim]) frag_unclaim(claims[claim]);
          claims.delete();
        end
      end
    end
  end
  foreach (pieces[index]) send(pieces[index], 0, 0);
  frag_finish("frag_zipf");
  measure("frag_series", $sformatf("%0d", series));
  measure("headers", $sformatf("%0d", model.counts[COUNT_HEADER]));
endtask

// INNER FRAGMENTS IN TUNNELS
task automatic test_frag_tunnel();
  cal_frame_t flows[$];
  int         inner_seen;
  frag_setup(383, 1000);
  set_port(0, PROFILE_INNER, 5'b11111);
  set_port(1, PROFILE_OUTER, RssAllFourTuple);
  set_port(2, PROFILE_INNER, RssAllFourTuple);
  set_port(3, PROFILE_L3, 5'b10011);

  for (int index = 0; index < 24; index++) begin
    cal_frame_t frame;
    frame = default_frame();
    frame.outer = random_level(30, 0);
    if ($urandom_range(1) != 0) frame.tunnel = TUNNEL_VXLAN;
    else frame.tunnel = TUNNEL_NVGRE;
    frame.vni = 24'($urandom());
    frame.inner = random_level(50, 50);
    frame.inner.tags = $urandom_range(1);
    flows.push_back(frame);
  end
  load_masks(NUM_GROUPS);
  for (int rule = 0; rule < 48; rule++) begin
    bit error;
    cal_frame_t frame;
    frame = flows[rule%flows.size()];
    insert_from_key(rule, rule % NUM_GROUPS,
                    key_of(build(fragment_frame(frame, 1'b1, 0, 64, 1'b1)), rule % 2 ? 2 : 0),
                    error);
  end
  drain();
  clear_counters();
  u_res.set_ready_percent(80);

  inner_seen = 0;
  for (int round = 0; round < 12; round++) begin
    for (int index = 0; index < 6; index++) begin
      frag_datagram_t datagram;
      cal_frame_t     twin;
      int             port;
      int             pieces;
      port = $urandom_range(3);
      datagram = frag_split(flows[$urandom_range(flows.size()-1)], 1'b1, port, $urandom_range(5, 2));
      pieces = datagram.offsets.size();
      if (port == 0 || port == 2) begin
        inner_seen++;
        void'(frag_claim(datagram.set));
      end

      // The same inner datagram in another tunnel scope is a series of its own
      twin = datagram.frame;
      twin.vni = twin.vni ^ 24'h1;
      for (int piece = 0; piece < pieces; piece++) begin
        frag_batch_add(frag_bytes(datagram, piece), port, 2 * index);
        frag_batch_add(build(fragment_frame(
                       twin,
                       1'b1,
                       datagram.offsets[piece],
                       datagram.payloads[piece],
                       piece != pieces - 1
                       )), port, 2 * index + 1);
      end
    end

    // Each series in its own random order
    for (int index = 0; index < frag_batch_bytes.size(); index++) begin
      int other;
      other = $urandom_range(frag_batch_bytes.size() - 1);
      if (frag_batch_stream[other] == frag_batch_stream[index]) begin
        cal_bytes_t bytes;
        bytes = frag_batch_bytes[index];
        frag_batch_bytes[index] = frag_batch_bytes[other];
        frag_batch_bytes[other] = bytes;
      end
    end
    frag_batch_send(2);
    frag_unclaim_all();
    drain();
  end
  frag_finish("frag_tunnel");
  measure("frag_inner_datagrams", $sformatf("%0d", inner_seen));
endtask

// ORDER BEHIND PARKED FRAGMENTS AND FREEING
task automatic test_frag_order();
  cal_frame_t flows[$];
  frag_setup(15, 200);
  for (int index = 0; index < 8; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 16);
  clear_counters();

  // Twenty parked pieces, the first fragment, and at once the piece that completes the datagram
  for (int round = 0; round < 6; round++) begin
    frag_datagram_t datagram;
    int order[$];
    int pieces;
    longint start;
    u_res.set_ready_percent(round < 3 ? 100 : 40);
    datagram = frag_split(flows[round], 1'b0, 0, 22);
    pieces = datagram.offsets.size();
    for (int piece = 1; piece < pieces - 1; piece++) order.push_back(piece);
    frag_shuffle(order);
    foreach (order[position]) frag_send(datagram, order[position], 0);
    frag_send(datagram, 0, 0);
    frag_send(datagram, pieces - 1, 0);
    frag_accepted(start);
    frag_unclaim_all();
    drain();
    while (cycle < start + frag_lifetime()) @(posedge clk);
  end

  // The same with the result port held across completion, then a duplicate of a piece
  for (int round = 0; round < 3; round++) begin
    frag_datagram_t datagram;
    int pieces;
    longint start;
    u_res.set_hold(1'b1);
    datagram = frag_split(flows[6+round%2], 1'b0, 0, 12);
    pieces = datagram.offsets.size();
    for (int piece = pieces - 2; piece >= 1; piece--) frag_send(datagram, piece, 0);
    frag_send(datagram, 0, 0);
    frag_send(datagram, pieces - 1, 0);
    frag_send(datagram, 3, 4 * round);
    wait_cycles(300);
    u_res.set_hold(1'b0);
    frag_accepted(start);
    frag_unclaim_all();
    drain();
    while (cycle < start + frag_lifetime()) @(posedge clk);
  end
  frag_finish("frag_order");
  measure("frag_late_duplicate", $sformatf(
          "overlap %0d timeout %0d", model.frag.either_overlap, model.frag.either_timeout));
endtask

// LATER PIECES WHILE RELEASED FRAGMENTS DRAIN
task automatic test_frag_behind();
  cal_frame_t flows[$];
  int         queued_before;
  int         overlap_before;
  frag_setup(15, 400);
  for (int index = 0; index < 8; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 16);
  clear_counters();

  // Forty pieces, the middle ones sent downward so that they merge into one range
  for (int round = 0; round < 6; round++) begin
    frag_datagram_t datagram;
    int             pieces;
    int             parked;
    longint         start;
    // A port that is always ready leaves gaps between releases in which a result from D could
    // pass the parked pieces, and a slow one keeps many of them parked.
    u_res.set_ready_percent(round % 2 ? 100 : 25);
    datagram = frag_split(flows[round], 1'b0, 0, 40);
    pieces = datagram.offsets.size();
    for (int piece = pieces - 2; piece >= 1; piece--) frag_send(datagram, piece, 0);
    frag_send(datagram, 0, 0);
    while (u_hdr.pending() != 0) @(posedge clk);
    parked = model.frag.open_waits();

    // Once the first parked piece has left, the last piece completes the datagram and a
    // duplicate follows. Both reach D while dozens of pieces are still parked.
    queued_before = model.frag.queued_behind;
    overlap_before = model.frag.overlap_parked;
    while (model.frag.open_waits() >= parked) @(posedge clk);
    frag_send(datagram, pieces - 1, 0);
    frag_send(datagram, 1 + round, 0);
    frag_accepted(start);
    check(model.frag.queued_behind == queued_before + 1, $sformatf(
          "round %0d: last piece not sent behind parked pieces", round));
    check(model.frag.overlap_parked == overlap_before + 1, $sformatf(
          "round %0d: duplicate not sent while pieces are parked", round));
    frag_unclaim_all();
    drain();
    while (cycle < start + frag_lifetime()) @(posedge clk);
  end
  frag_finish("frag_behind");
  measure("frag_queued_behind", $sformatf("%0d", model.frag.queued_behind));
  measure("frag_overlap_parked", $sformatf("%0d", model.frag.overlap_parked));
endtask

// FIRST FRAGMENT WITH A PARSER EXCEPTION
task automatic test_frag_exception();
  cal_frame_t flows[$];
  frag_setup(15, 300);
  for (int index = 0; index < 8; index++) flows.push_back(random_frame(0, 100));
  frag_rules(flows, 16);
  clear_counters();

  // Truncated ports, L4 past the window, a MAC error, and a MAC error on a later piece
  for (int round = 0; round < 8; round++) begin
    frag_datagram_t datagram;
    cal_frame_t     frame;
    cal_bytes_t     first;
    cal_parse_t     parse;
    cal_exc_e       intended;
    int             first_len;
    int             variant;
    longint         start;
    variant = round % 4;
    u_res.set_ready_percent(round < 4 ? 100 : 60);
    frame = flows[round];
    if (variant == 1) begin
      frame.outer = random_level(100, 100);
      frame.outer.tags = 2;
      frame.outer.ipv6_extensions = 1;
      frame.outer.ipv6_ext_len = 6;
    end
    datagram = frag_split(frame, 1'b0, 0, 4);
    first = frag_bytes(datagram, 0);
    first_len = variant == 0 ? fragment_l3_start(datagram.frame, 1'b0) + 22 : first.size();
    case (variant)
      0: intended = EXC_TRUNCATED;
      1: intended = EXC_L4_BEYOND;
      2: intended = EXC_MAC_ERROR;
      default: intended = EXC_NONE;
    endcase
    parse = model.parse(window(first), first_len, variant == 2, 0);
    check(parse.exception == intended && parse.frag.is_fragment, $sformatf(
          "model gives exception %0d, fragment %0d for variant %0d",
          parse.exception, parse.frag.is_fragment, variant));

    frag_send(datagram, 2, 0);
    if (variant == 3) send(frag_bytes(datagram, 1), 0, 0, -1, 1'b1);
    send(first, 0, 2, first_len, variant == 2);
    wait_cycles(40);
    frag_send(datagram, 1, 0);
    frag_send(datagram, 3, 3);

    // A MAC error left the series without a result, so a clean first fragment completes it
    if (variant == 2) begin
      wait_cycles(40);
      frag_send(datagram, 0, 0);
    end
    frag_accepted(start);
    frag_unclaim_all();
    drain();
    while (cycle < start + frag_lifetime()) @(posedge clk);
  end
  frag_finish("frag_exception");
endtask

// SET, RANGE AND PARK LIMITS
task automatic test_frag_limits();
  cal_frame_t     flows[$];
  frag_datagram_t crowd[$];
  frag_datagram_t ranges;
  int             set;
  longint         start;
  frag_setup(15, 150);
  for (int index = 0; index < 8; index++) flows.push_back(random_frame(50, 60));
  frag_rules(flows, 16);
  clear_counters();

  // Six series in one set: four parked pieces hold the ways, the next two get FRAG_SET_FULL
  crowd.push_back(frag_split(flows[0], 1'b0, 0, 3));
  set = crowd[0].set;
  while (crowd.size() < 6) begin
    frag_datagram_t datagram;
    datagram = crowd[0];
    do begin
      cal_frame_level_t level;
      level = datagram.frame.outer;
      level.fragment_id = 32'(frag_next_id);
      frag_next_id++;
      datagram.frame.outer = level;
    end while (model.frag_set(frag_info(datagram.frame, 1'b0, 0).series) != set);
    crowd.push_back(datagram);
  end
  for (int index = 0; index < 5; index++) frag_send(crowd[index], 1, 1);
  frag_send(crowd[5], 0, 1);

  // Eight disjoint ranges and a ninth refused, then merges make room for it. The first
  // fragment joins the lowest range, and a last fragment far out is refused again.
  ranges.frame = flows[1];
  ranges.inner = 1'b0;
  ranges.port = 0;
  ranges.set = frag_place(ranges.frame, 1'b0, 0, FragQuietWays);
  ranges.claim = frag_claim(ranges.set);
  for (int index = 1; index <= 9; index++) begin
    ranges.offsets.push_back(64 * index);
    ranges.payloads.push_back(48);
  end
  ranges.offsets.push_back(64 * 1 + 6);
  ranges.payloads.push_back(48);
  ranges.offsets.push_back(64 * 2 + 6);
  ranges.payloads.push_back(464);
  ranges.offsets.push_back(0);
  ranges.payloads.push_back(512);
  ranges.offsets.push_back(64 * 20);
  ranges.payloads.push_back(100);
  for (int piece = 0; piece < 9; piece++) frag_send(ranges, piece, 1);
  frag_send(ranges, 9, 1);
  frag_send(ranges, 10, 1);
  frag_send(ranges, 8, 1);
  frag_send(ranges, 11, 1);
  frag_send(ranges, 12, 1);
  frag_accepted(start);
  frag_unclaim_all();
  drain();
  while (cycle < start + frag_lifetime()) @(posedge clk);

  // Sixty-four parked pieces fill the pool, then a new series and a known one are refused
  for (int index = 0; index < 17; index++) crowd.push_back(frag_split(flows[2+index%6], 1'b0, 0, 6));
  for (int index = 0; index < 16; index++) begin
    for (int piece = 1; piece <= 4; piece++) frag_send(crowd[6+index], piece, 0);
  end
  frag_send(crowd[6+16], 2, 2);
  frag_send(crowd[6+3], 5, 2);
  frag_unclaim_all();
  frag_finish("frag_limits");
  check(model.frag.timeouts_seen == 68, $sformatf(
        "%0d fragments timed out, 68 parked", model.frag.timeouts_seen));
endtask
