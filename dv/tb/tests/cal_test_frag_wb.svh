// WRITE-BACKS AGAINST A BUSY RESULT RAM
localparam int FragWbMinBlocked = 1;  // cycles of a result offered while write-backs are refused

// Zero in a build without the bound checkers
function automatic longint unsigned frag_wb_blocked_cycles();
  return cal_cover_count_pkg::frag_wb_blocked_cycles;
endfunction

function automatic longint unsigned frag_wb_known_cycles();
  return cal_cover_count_pkg::frag_wb_known_cycles;
endfunction

// A first fragment with a parser code: its ports are cut off by the frame length, so the series
// key is read but the result is TRUNCATED, and its code is written to the series at D.
function automatic int frag_coded_len(input frag_datagram_t datagram);
  return fragment_l3_start(datagram.frame, 1'b0) + ip_header_len(datagram.frame.outer) + 2;
endfunction

function automatic bit frag_coded_ok(input frag_datagram_t datagram);
  cal_bytes_t bytes;
  cal_parse_t parse;
  bytes = frag_bytes(datagram, 0);
  parse = model.parse(window(bytes), frag_coded_len(datagram), 1'b0, 0);
  return parse.frag.is_fragment && parse.frag.is_first && parse.exception != EXC_NONE &&
      parse.exception != EXC_MAC_ERROR;
endfunction

task automatic frag_send_coded(input frag_datagram_t datagram, input int gap);
  send(frag_bytes(datagram, 0), datagram.port, gap, frag_coded_len(datagram));
endtask

// A chain of first fragments of one cold flow, each of its own series, waits behind one miss
// and is released back to back. Coded first fragments of other series reach D meanwhile and
// write the result RAM there, so the write-backs of the chain queue up. Some series park a
// piece first, so write-backs also start dense parked releases.
task automatic test_frag_wb_blocked();
  cal_frame_t flows[$];
  cal_frame_t coded_flows[$];
  int         rounds;
  int         chained;
  int         coded;
  int         parked;
  int         held_rounds;
  int         blocked_rounds;
  longint     blocked_before;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
  frag_setup(15, 40);
  for (int index = 0; index < rounds; index++) flows.push_back(random_frame(30, 60));
  for (int index = 0; index < 16; index++) coded_flows.push_back(random_frame(0, 60));
  frag_rules(flows, 2 * rounds);
  clear_counters();
  chained = 0;
  coded = 0;
  parked = 0;
  held_rounds = 0;
  blocked_rounds = 0;
  blocked_before = frag_wb_blocked_cycles();

  for (int round = 0; round < rounds; round++) begin
    frag_datagram_t chain[$];
    int             chain_len;
    int             coded_len;
    int             lead;
    int             hold;
    bit             parks  [$];
    longint         start;
    longint         round_blocked;
    chain_len = $urandom_range(12, 4);
    coded_len = $urandom_range(56, 24);
    lead = 0;
    if ($urandom_range(3) == 0) lead = $urandom_range(16);
    hold = 0;
    if ($urandom_range(3) == 0) hold = $urandom_range(60, 10);
    u_res.set_ready_percent(round % 4 == 3 ? 85 : 100);
    round_blocked = frag_wb_blocked_cycles();

    // Two-piece datagrams of one flow that the cache has not seen
    for (int index = 0; index < chain_len; index++) begin
      frag_datagram_t datagram;
      datagram = frag_split(flows[round], 1'b0, 0, 2);
      chain.push_back(datagram);
      parks.push_back($urandom_range(1));
    end
    foreach (chain[index]) begin
      if (parks[index]) begin
        frag_send(chain[index], 1, 0);
        parked++;
      end
    end
    // The hold ends on its own, because the input stalls while the port is held
    if (hold != 0) begin
      u_res.set_hold(1'b1);
      held_rounds++;
      fork
        begin
          wait_cycles(hold);
          u_res.set_hold(1'b0);
        end
      join_none
    end
    foreach (chain[index]) frag_send(chain[index], 0, 0);
    chained += chain_len;

    // Coded first fragments back to back behind the chain
    for (int index = 0; index < coded_len; index++) begin
      frag_datagram_t datagram;
      do begin
        datagram = frag_split(coded_flows[$urandom_range(coded_flows.size()-1)], 1'b0, 0, 3);
        if (!frag_coded_ok(datagram)) frag_unclaim(datagram.claim);
      end while (!frag_coded_ok(datagram));
      frag_send_coded(datagram, index == 0 ? lead : 0);
      coded++;
    end

    // The pieces not parked complete their datagrams from the known series result
    foreach (chain[index]) begin
      if (!parks[index]) frag_send(chain[index], 1, 0);
    end
    frag_accepted(start);
    frag_unclaim_all();
    drain();
    if (frag_wb_blocked_cycles() != round_blocked) blocked_rounds++;
    while (cycle < start + frag_lifetime()) @(posedge clk);
  end
  frag_finish("frag_wb_blocked");
  measure("frag_wb_chained_first", $sformatf("%0d", chained));
  measure("frag_wb_coded_first", $sformatf("%0d", coded));
  measure("frag_wb_parked", $sformatf("%0d", parked));
  measure("frag_wb_held_rounds", $sformatf("%0d", held_rounds));
  measure("frag_wb_blocked_rounds", $sformatf("%0d", blocked_rounds));
  measure("frag_wb_blocked_cycles", $sformatf("%0d", frag_wb_blocked_cycles() - blocked_before));
  measure("frag_wb_known_cycles", $sformatf("%0d", frag_wb_known_cycles()));
  check(frag_wb_blocked_cycles() - blocked_before >= FragWbMinBlocked,
        "no result was offered while the fragment table refused write-backs");
endtask

// SECOND FIRST FRAGMENTS
// Two first fragments of one series meet at D in consecutive or nearby cycles, clean or coded,
// empty or not, after a parked piece. The later one must get FRAG_OVERLAP, or keep its parser
// code, and write nothing back, so the parked pieces and the last piece leave with the earlier
// one's result.
typedef enum int {
  FRAG_SECOND_CLEAN_CLEAN,
  FRAG_SECOND_CLEAN_CODED,
  FRAG_SECOND_CODED_CLEAN,
  FRAG_SECOND_CLEAN_EMPTY,
  FRAG_SECOND_EMPTY_CLEAN,
  FRAG_SECOND_CODED_EMPTY,
  FRAG_SECOND_EMPTY_CODED,
  FRAG_SECOND_EMPTY_EMPTY,
  FRAG_SECOND_CODED_CODED
} frag_second_e;

localparam int FragSecondKinds = 9;

// First fragment kinds of each pair: 0 clean, 1 coded, 2 empty
localparam int FragSecondEarlier[FragSecondKinds] = '{0, 0, 1, 0, 2, 1, 2, 2, 1};
localparam int FragSecondLater[FragSecondKinds] = '{0, 1, 0, 2, 0, 2, 1, 2, 1};

task automatic frag_send_first(input frag_datagram_t datagram, input int kind, input int gap);
  case (kind)
    0: frag_send(datagram, 0, gap);
    1: frag_send_coded(datagram, gap);
    default: send(frag_piece(datagram.frame, 1'b0, 0, 0, 1'b1), datagram.port, gap);
  endcase
endtask

task automatic test_frag_second_first();
  cal_frame_t flows[$];
  int         rounds;
  int         first_kind;
  int         last_kind;
  int         pairs[FragSecondKinds];
  int         warm;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
  if (!$value$plusargs("first_kind=%d", first_kind)) first_kind = 0;
  if (!$value$plusargs("last_kind=%d", last_kind)) last_kind = 5;
  if (first_kind < 0 || last_kind >= FragSecondKinds || first_kind > last_kind) begin
    $fatal(1, "first_kind and last_kind must select pair kinds 0 to %0d", FragSecondKinds - 1);
  end
  frag_setup(15, 60);
  for (int index = 0; index < 8; index++) flows.push_back(random_frame(0, 60));
  frag_rules(flows, 16);
  clear_counters();

  // Half the flows are warm, so their first fragments hit and write back within a few cycles
  for (int index = 0; index < 4; index++) send_frame(flows[index], 0, 0);
  drain();
  warm = 0;

  for (int round = 0; round < rounds; round++) begin
    longint start;
    u_res.set_ready_percent(round % 3 == 2 ? 60 : 100);
    for (int index = first_kind; index <= last_kind; index++) begin
      frag_datagram_t datagram;
      frag_second_e   kind;
      int             earlier;
      int             later;
      kind = frag_second_e'(index);
      do begin
        datagram = frag_split(flows[$urandom_range(flows.size()-1)], 1'b0, 0, 3);
        if (!frag_coded_ok(datagram)) frag_unclaim(datagram.claim);
      end while (!frag_coded_ok(datagram));
      earlier = FragSecondEarlier[kind];
      later = FragSecondLater[kind];
      pairs[kind]++;
      frag_send(datagram, 1, 0);
      frag_send_first(datagram, earlier, 0);
      frag_send_first(datagram, later, round % 4);
      frag_send(datagram, 2, $urandom_range(3));
    end
    frag_accepted(start);
    frag_unclaim_all();
    drain();
    while (cycle < start + frag_lifetime()) @(posedge clk);
  end
  frag_finish("frag_second_first");
  measure("frag_second_pairs", $sformatf("%0d %0d %0d %0d %0d %0d %0d %0d %0d", pairs[0],
                                         pairs[1], pairs[2], pairs[3], pairs[4], pairs[5],
                                         pairs[6], pairs[7], pairs[8]));
  measure("frag_wb_known_cycles", $sformatf("%0d", frag_wb_known_cycles()));
  check(frag_wb_known_cycles() == 0, "a write-back was written into a series with a known result");
endtask
