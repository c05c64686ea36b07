// 64-BIT COUNTERS
typedef struct {
  bit                        write;
  logic [APB_ADDR_WIDTH-1:0] addr;
  logic [31:0]               data;
  logic [3:0]                strb;
} counter_access_t;

typedef struct {
  logic [31:0] data;
  bit          error;
  longint      edge_number;
} counter_done_t;

function automatic string counter_name(input int counter);
  cal_counter_e name;
  name = cal_counter_e'(counter);
  return name.name();
endfunction

function automatic counter_access_t counter_ctrl_access(input logic [31:0] data);
  return '{write: 1'b1, addr: REG_CTRL, data: data, strb: 4'b1111};
endfunction

function automatic counter_access_t counter_read_access(input int counter, input bit high);
  return '{write: 1'b0, addr: counter_addr(counter, high), data: '0, strb: 4'b0000};
endfunction

function automatic counter_access_t counter_write_access(input int counter, input bit high,
                                                         input logic [31:0] data,
                                                         input logic [3:0] strb = 4'b1111);
  return '{write: 1'b1, addr: counter_addr(counter, high), data: data, strb: strb};
endfunction

// Posts the accesses together, so that a write completes two edges after the access before it
// and a read, with its wait state, three edges after it.
task automatic counter_burst(input counter_access_t accesses[$], output counter_done_t done[$]);
  longint tickets[$];
  done.delete();
  foreach (accesses[index]) begin
    tickets.push_back(u_apb.post(accesses[index].write, accesses[index].addr,
                                 accesses[index].data, accesses[index].strb));
  end
  foreach (tickets[index]) begin
    counter_done_t result;
    int waits;
    u_apb.collect(tickets[index], result.data, result.error, waits, result.edge_number);
    done.push_back(result);
  end
  for (int index = 1; index < done.size(); index++) begin
    check(done[index].edge_number == done[index-1].edge_number + (accesses[index].write ? 2 : 3),
          $sformatf("burst access %0d completed %0d edges after the one before", index,
                    done[index].edge_number - done[index-1].edge_number));
  end
endtask

task automatic counter_write64(input int counter, input logic [63:0] value);
  reg_set(counter_addr(counter, 1'b1), value[63:32]);
  reg_set(counter_addr(counter, 1'b0), value[31:0]);
endtask

// Configures the engine and leaves it disabled.
task automatic counters_setup();
  wait_init();
  reg_set(REG_DEFAULT_ACTION, {16'd0, DefaultActionValue});
  reg_set(REG_EXCEPTION_ACTION, {16'd0, ExceptionActionValue});
  for (int port = 0; port < NUM_PORTS; port++) set_port(port, PROFILE_OUTER, RssAllFourTuple);
endtask

// With the engine disabled, one header held on the port makes a STALL event in every cycle.
task automatic counters_hold_header();
  send_frame(random_frame(0, 50), 0, 0);
  while (!hdr_valid) @(posedge clk);
  wait_cycles(2);
  check(hdr_valid && !hdr_ready, "held header not stalled");
endtask

function automatic void counters_check_stalled(input string phase);
  check(hdr_valid && !hdr_ready, $sformatf("%s: header no longer stalled", phase));
endfunction

// Back-to-back headers with the MAC error flag, so that every header and result is an event
// of HEADER, RESULT and EXCEPTION without a cache lookup.
task automatic counters_error_traffic(input int count);
  for (int index = 0; index < count; index++) begin
    send(build(random_frame(30, 50)), $urandom_range(NUM_PORTS - 1), 0, -1, 1'b1);
  end
endtask

// REGISTER ACCESS
task automatic test_counters_access();
  logic        [31:0] value;
  logic        [63:0] count;
  logic        [63:0] preload  [NUM_COUNTERS];
  bit                 error;
  logic        [ 3:0] strobes  [5] = '{4'b0000, 4'b0001, 4'b0111, 4'b1110, 4'b1000};
  logic [APB_ADDR_WIDTH-1:0] unmapped[5] = '{12'h460, 12'h464, 12'h47C, 12'h3FC, 12'h4F8};
  cal_frame_t         flows    [$];
  longint unsigned    counts   [NUM_COUNTERS];

  counters_setup();

  // Reset values
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    reg_read(counter_addr(counter, 1'b1), value);
    check(value == 0, $sformatf("COUNTER%0d_HI reads 0x%08h after reset", counter, value));
    read_counter(counter, count);
    check(count == 0, $sformatf("counter %0d reads 0x%016h after reset", counter, count));
  end

  // Preload, latches untouched by the writes
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    preload[counter] = {$urandom(), $urandom()};
    counter_write64(counter, preload[counter]);
  end
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    reg_read(counter_addr(counter, 1'b1), value);
    check(value == 0, $sformatf("COUNTER%0d_HI reads 0x%08h after a write, latch 0", counter, value
          ));
  end

  // Each counter has its own latch
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    reg_read(counter_addr(counter, 1'b0), value);
    check(value == preload[counter][31:0], $sformatf(
          "COUNTER%0d_LO 0x%08h, preloaded 0x%08h", counter, value, preload[counter][31:0]));
  end
  for (int counter = NUM_COUNTERS - 1; counter >= 0; counter--) begin
    reg_read(counter_addr(counter, 1'b1), value);
    check(value == preload[counter][63:32], $sformatf(
          "COUNTER%0d_HI 0x%08h, preloaded 0x%08h", counter, value, preload[counter][63:32]));
  end

  // Partial strobes are refused on both words
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    foreach (strobes[index]) begin
      u_apb.write_strobe(counter_addr(counter, index % 2 == 1), ~preload[counter][31:0],
                         strobes[index], error);
      check(error, $sformatf("COUNTER%0d write with pstrb %b accepted", counter, strobes[index]));
    end
    read_counter(counter, count);
    check(count == preload[counter], $sformatf(
          "counter %0d 0x%016h after refused writes, preloaded 0x%016h",
          counter,
          count,
          preload[counter]
          ));
  end

  // Addresses around the counter block
  foreach (unmapped[index]) begin
    u_apb.read(unmapped[index], value, error);
    check(error && value == 0, $sformatf(
          "read 0x%03h: 0x%08h pslverr %0d", unmapped[index], value, error));
    u_apb.write(unmapped[index], 32'hFFFF_FFFF, error);
    check(error, $sformatf("write 0x%03h accepted", unmapped[index]));
  end

  // The clear leaves the latches
  reg_read(counter_addr(COUNT_MISS, 1'b0), value);
  clear_counters();
  reg_read(counter_addr(COUNT_MISS, 1'b1), value);
  check(value == preload[COUNT_MISS][63:32], $sformatf(
        "COUNTER1_HI 0x%08h after a clear, latch 0x%08h", value, preload[COUNT_MISS][63:32]));
  reg_set(counter_addr(COUNT_MISS, 1'b1), 32'h1234_5678);
  reg_read(counter_addr(COUNT_MISS, 1'b1), value);
  check(value == preload[COUNT_MISS][63:32], $sformatf(
        "COUNTER1_HI 0x%08h after a write to it, latch 0x%08h", value, preload[COUNT_MISS][63:32]
        ));
  read_counters(counts);
  foreach (counts[counter]) begin
    logic [63:0] expected;
    expected = counter == COUNT_MISS ? 64'h1234_5678_0000_0000 : 64'd0;
    check(counts[counter] == expected, $sformatf(
          "counter %0d 0x%016h after the clear, expected 0x%016h", counter, counts[counter],
          expected));
  end

  // Low-word carry of the cache counters, preloaded while idle
  for (int index = 0; index < 64; index++) flows.push_back(random_frame(30, 50));
  counter_write64(COUNT_HIT, 64'h0000_0003_FFFF_FF80);
  counter_write64(COUNT_MISS, 64'h0000_0001_FFFF_FFE0);
  counter_write64(COUNT_FILL, 64'h0000_0001_FFFF_FFE0);
  counter_write64(COUNT_SEARCH, 64'h0000_0001_FFFF_FFF0);
  counter_write64(COUNT_HEADER, 64'h0000_00FF_FFFF_FF00);
  counter_write64(COUNT_RESULT, 64'h0000_00FF_FFFF_FF00);
  counter_write64(COUNT_MERGE, 64'd0);
  counter_write64(COUNT_PROBE, 64'd0);
  counter_write64(COUNT_FRAG_TIMEOUT, 64'd0);
  start_engine();
  for (int round = 0; round < 4; round++) foreach (flows[index]) send_frame(flows[index], 0, 0);
  drain();
  wait_empty();
  check_counters("carry", 1'b1);
  check(model.counts[COUNT_HIT] >> 32 == 4 && model.counts[COUNT_MISS] >> 32 == 2 &&
            model.counts[COUNT_HEADER] >> 32 == 64'h100, "preloads did not reach the carry");
endtask

// 64-BIT READS ACROSS A CARRY
// Reads of STALL spaced by 3 cycles inside a pair and 6 cycles between pairs, with the phase
// moved by one cycle each round so that a pair falls on each side of the carry.
task automatic counters_stall_carry(input int round, inout int straddles);
  counter_access_t accesses[$];
  counter_done_t   done    [$];
  logic     [63:0] first;
  logic     [31:0] high;

  high = 32'h0000_0007 + round;
  reg_set(counter_addr(COUNT_STALL, 1'b1), high);
  reg_set(counter_addr(COUNT_STALL, 1'b0), 32'hFFFF_FFD0);
  wait_cycles(round);
  for (int pair = 0; pair < 24; pair++) begin
    accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
    accesses.push_back(counter_read_access(COUNT_STALL, 1'b1));
  end
  counter_burst(accesses, done);
  counters_check_stalled("carry");
  first = {done[1].data, done[0].data};
  for (int pair = 0; pair < 24; pair++) begin
    logic [63:0] count;
    logic [63:0] expected;
    count = {done[2*pair+1].data, done[2*pair].data};
    expected = first + 64'(done[2*pair].edge_number - done[0].edge_number);
    check(count == expected, $sformatf(
          "round %0d pair %0d: STALL 0x%016h, held 0x%016h at the low word read",
          round,
          pair,
          count,
          expected
          ));
    if (done[2*pair].data >= 32'hFFFF_FFFE) straddles++;
  end
  check(first[63:32] == high && {done[47].data, done[46].data} >> 32 == 64'(high) + 1, $sformatf(
        "round %0d did not cross the carry", round));
endtask

// Reads HEADER or HIT pairs while traffic runs. A torn pair is off by 2^32, which the bounds
// catch. HEADER reads are also predicted exactly by the scoreboard.
task automatic counters_traffic_carry(input cal_counter_e counter, input int pairs);
  logic [63:0] previous;
  longint      previous_edge;
  bit          crossed;
  previous = model.counts[counter];
  previous_edge = -1;
  crossed = 1'b0;
  for (int pair = 0; pair < pairs; pair++) begin
    counter_access_t accesses[$];
    counter_done_t   done    [$];
    logic     [63:0] count;
    accesses.push_back(counter_read_access(counter, 1'b0));
    accesses.push_back(counter_read_access(counter, 1'b1));
    counter_burst(accesses, done);
    count = {done[1].data, done[0].data};
    check(count >= previous && count <= model.counts[counter], $sformatf(
          "%s pair %0d: 0x%016h outside 0x%016h to 0x%016h",
          counter.name(),
          pair,
          count,
          previous,
          model.counts[counter]
          ));
    if (previous_edge >= 0) begin
      check(count - previous <= 64'(done[0].edge_number - previous_edge), $sformatf(
            "%s pair %0d: grew by %0d in %0d cycles",
            counter.name(),
            pair,
            count - previous,
            done[0].edge_number - previous_edge
            ));
    end
    if (count[63:32] != previous[63:32]) crossed = 1'b1;
    previous = count;
    previous_edge = done[0].edge_number;
    wait_cycles($urandom_range(3));
  end
  check(crossed, $sformatf("%s reads did not cross the carry", counter.name()));
endtask

task automatic test_counters_carry();
  cal_frame_t flows[$];
  int straddles;

  counters_setup();
  counters_hold_header();
  straddles = 0;
  for (int round = 0; round < 4; round++) counters_stall_carry(round, straddles);
  measure("carry_straddling_pairs", $sformatf("%0d", straddles));
  check(straddles > 0, "no pair had its low word read just before the carry");

  // Headers back to back across the HEADER carry
  start_engine();
  drain();
  counter_write64(COUNT_HEADER, 64'h0000_0002_FFFF_FF00);
  fork
    counters_error_traffic(600);
  join_none
  while (!hdr_valid) @(posedge clk);
  counters_traffic_carry(COUNT_HEADER, 60);
  wait fork;
  drain();

  // All-hit traffic across the HIT carry
  for (int index = 0; index < 32; index++) flows.push_back(random_frame(30, 50));
  foreach (flows[index]) send_frame(flows[index], 0, 0);
  drain();
  wait_empty();
  counter_write64(COUNT_HIT, 64'h0000_0005_FFFF_FF40);
  fork
    for (int index = 0; index < 800; index++) send_frame(flows[$urandom_range(31)], 0, 0);
  join_none
  while (!hdr_valid) @(posedge clk);
  counters_traffic_carry(COUNT_HIT, 60);
  wait fork;
  drain();
  wait_empty();
  check_counters("carry", 1'b1);
endtask

// WRITE AND EVENT IN ONE CYCLE
task automatic test_counters_write_event();
  counter_access_t accesses[$];
  counter_done_t   done    [$];
  logic     [31:0] high;
  longint          lost_before[NUM_COUNTERS];

  counters_setup();
  counters_hold_header();
  reg_read(counter_addr(COUNT_STALL, 1'b0), high);
  reg_read(counter_addr(COUNT_STALL, 1'b1), high);

  // Low-word write, then reads three and six cycles later
  accesses.delete();
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b0, 32'h0000_1000));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b1));
  counter_burst(accesses, done);
  check({done[2].data, done[1].data} == {high, 32'h0000_1002}, $sformatf(
        "STALL 0x%08h_%08h after a low-word write, expected 0x%08h_00001002",
        done[2].data,
        done[1].data,
        high
        ));

  // Low word written to all ones, the next event carries and one more follows before the read
  accesses.delete();
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b0, 32'hFFFF_FFFF));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b1));
  counter_burst(accesses, done);
  check({done[2].data, done[1].data} == {high + 32'd1, 32'd1}, $sformatf(
        "STALL 0x%08h_%08h after writing all ones, expected 0x%08h_00000001",
        done[2].data,
        done[1].data,
        high + 1
        ));

  // High-word write in the cycle whose event would carry
  accesses.delete();
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b0, 32'hFFFF_FFFE));
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b1, 32'h0000_0042));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b1));
  counter_burst(accesses, done);
  check({done[3].data, done[2].data} == {32'h0000_0043, 32'd1}, $sformatf(
        "STALL 0x%08h_%08h after a high-word write on the carry, expected 0x00000043_00000001",
        done[3].data,
        done[2].data
        ));

  // Low-word write in the same cycle, the high word keeps its value
  accesses.delete();
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b0, 32'hFFFF_FFFE));
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b0, 32'h0000_0005));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b1));
  counter_burst(accesses, done);
  check({done[3].data, done[2].data} == {32'h0000_0043, 32'h0000_0007}, $sformatf(
        "STALL 0x%08h_%08h after a low-word write on the carry, expected 0x00000043_00000007",
        done[3].data,
        done[2].data
        ));

  // A refused write does not drop the event
  accesses.delete();
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b0, 32'h0000_0100));
  accesses.push_back(counter_write_access(COUNT_STALL, 1'b0, 32'h0000_0000, 4'b0111));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
  counter_burst(accesses, done);
  check(done[1].error && done[2].data == 32'h0000_0104, $sformatf(
        "STALL 0x%08h after a refused write (pslverr %0d), expected 0x00000104",
        done[2].data,
        done[1].error
        ));
  counters_check_stalled("write");

  // Writes during back-to-back headers and results
  start_engine();
  drain();
  foreach (lost_before[counter]) lost_before[counter] = model.lost_events[counter];
  fork
    counters_error_traffic(1500);
  join_none
  wait_cycles(40);
  for (int round = 0; round < 12; round++) begin
    cal_counter_e counter;
    counter = round % 3 == 0 ? COUNT_HEADER : round % 3 == 1 ? COUNT_RESULT : COUNT_EXCEPTION;
    accesses.delete();
    accesses.push_back(counter_write_access(counter, round % 2 == 1, $urandom()));
    accesses.push_back(counter_read_access(counter, 1'b0));
    accesses.push_back(counter_read_access(counter, 1'b1));
    counter_burst(accesses, done);
    wait_cycles($urandom_range(7));
  end
  wait fork;
  drain();
  foreach (lost_before[counter]) begin
    if (counter == COUNT_HEADER || counter == COUNT_RESULT || counter == COUNT_EXCEPTION) begin
      measure($sformatf("events_lost_to_writes_%s", counter_name(counter)), $sformatf(
              "%0d", model.lost_events[counter] - lost_before[counter]));
      check(model.lost_events[counter] > lost_before[counter], $sformatf(
            "no write met an event of %s", counter_name(counter)));
    end
  end
  wait_empty();
  check_counters("write_event", 1'b1);
endtask

// CLEAR AND EVENT IN ONE CYCLE
task automatic test_counters_clear_event();
  counter_access_t accesses[$];
  counter_done_t   done    [$];
  longint          lost_before[NUM_COUNTERS];

  counters_setup();
  counters_hold_header();
  counter_write64(COUNT_STALL, 64'h0000_0009_0000_0000);
  counter_write64(COUNT_HEADER, 64'h0000_0004_0000_0007);

  // Latch taken before the clear, read after it
  accesses.delete();
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
  accesses.push_back(counter_ctrl_access(32'h2));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b1));
  accesses.push_back(counter_read_access(COUNT_HEADER, 1'b1));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b0));
  accesses.push_back(counter_read_access(COUNT_STALL, 1'b1));
  counter_burst(accesses, done);
  check(done[2].data == 32'h0000_0009, $sformatf(
        "COUNTER11_HI 0x%08h after a clear, latch 0x00000009", done[2].data));
  check(done[3].data == 32'h0, $sformatf(
        "COUNTER7_HI 0x%08h, latch never taken", done[3].data));
  check({done[5].data, done[4].data} == 64'd8, $sformatf(
        "STALL 0x%08h_%08h eight cycles after a clear on an event, expected 8",
        done[5].data,
        done[4].data
        ));
  counters_check_stalled("clear");

  // Clear while headers and results move every cycle
  start_engine();
  drain();
  foreach (lost_before[counter]) lost_before[counter] = model.lost_events[counter];
  fork
    counters_error_traffic(1500);
  join_none
  wait_cycles(40);
  for (int round = 0; round < 8; round++) begin
    accesses.delete();
    accesses.push_back(counter_ctrl_access(32'h3));
    accesses.push_back(counter_read_access(COUNT_HEADER, 1'b0));
    accesses.push_back(counter_read_access(COUNT_HEADER, 1'b1));
    accesses.push_back(counter_read_access(COUNT_RESULT, 1'b0));
    accesses.push_back(counter_read_access(COUNT_RESULT, 1'b1));
    accesses.push_back(counter_read_access(COUNT_EXCEPTION, 1'b0));
    accesses.push_back(counter_read_access(COUNT_EXCEPTION, 1'b1));
    counter_burst(accesses, done);
    wait_cycles($urandom_range(11));
  end
  wait fork;
  drain();
  foreach (lost_before[counter]) begin
    if (counter == COUNT_HEADER || counter == COUNT_RESULT || counter == COUNT_EXCEPTION) begin
      measure($sformatf("events_lost_to_clears_%s", counter_name(counter)), $sformatf(
              "%0d", model.lost_events[counter] - lost_before[counter]));
      check(model.lost_events[counter] > lost_before[counter], $sformatf(
            "no clear met an event of %s", counter_name(counter)));
    end
  end
  wait_empty();
  check_counters("clear_event", 1'b1);
endtask
