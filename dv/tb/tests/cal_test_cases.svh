// CASE FILE REPLAY
typedef struct {
  string                name;
  int                   frame_len;
  bit                   mac_error;
  logic [HDR_WIDTH-1:0] data;
} case_frame_t;

// Reads name, frame length, MAC error flag and window from each line of the case file.
task automatic read_cases(input string path, output case_frame_t cases[$]);
  int    file;
  string line;
  file = $fopen(path, "r");
  check(file != 0, $sformatf("cannot open %s", path));
  if (file == 0) return;
  while ($fgets(
      line, file
  ) > 0) begin
    case_frame_t entry;
    string hex;
    int exc_outer;
    int exc_inner;
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(
            line,
            "%s %d %d %d %d %s",
            entry.name,
            entry.frame_len,
            entry.mac_error,
            exc_outer,
            exc_inner,
            hex
        ) != 6) begin
      continue;
    end
    entry.data = '0;
    for (int index = 0; index < hex.len() / 2 && index < HDR_BYTES; index++) begin
      entry.data[8*index+:8] = 8'(hex.substr(2 * index, 2 * index + 1).atohex());
    end
    cases.push_back(entry);
  end
  $fclose(file);
endtask

task automatic test_cases();
  case_frame_t cases [$];
  cal_key_t    keys  [$];
  string       path;
  int          sent;
  bit          error;
  if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases/parser_frames.txt";
  read_cases(path, cases);
  check(cases.size() > 0, "no frames in the case file");
  setup_engine();
  load_masks(NUM_GROUPS);
  set_port(0, PROFILE_OUTER, RssAllFourTuple);
  set_port(1, PROFILE_INNER, 5'b11111);
  set_port(2, PROFILE_L3, RssAllFourTuple);
  set_port(3, PROFILE_RSVD, 5'b00000);

  // Rules from the keys the frames give on port 0
  foreach (cases[index]) begin
    cal_parse_t parse;
    parse = model.parse(cases[index].data, cases[index].frame_len, cases[index].mac_error, 0);
    if (parse.exception == EXC_NONE) keys.push_back(parse.key);
  end
  if (!$test$plusargs("skip_rules")) begin
    for (int rule = 0; rule < 64 && keys.size() != 0; rule++) begin
      insert_from_key(rule, rule % NUM_GROUPS, keys[$urandom_range(keys.size()-1)], error);
    end
  end

  // Every frame on every port. Fragments are left out, because a repeat overlaps its own series
  // and a lone non-first fragment waits for its series to time out.
  u_res.set_ready_percent(75);
  sent = 0;
  for (int round = 0; round < NUM_PORTS; round++) begin
    foreach (cases[index]) begin
      cal_model_header_t header;
      int port;
      port = (index + round) % NUM_PORTS;
      if (model.parse(
              cases[index].data, cases[index].frame_len, cases[index].mac_error, PORT_WIDTH'(port)
          ).frag.is_fragment) begin
        continue;
      end
      while (free_handles.size() == 0 || u_hdr.items.size() > 8) @(posedge clk);
      header.handle = HANDLE_WIDTH'(free_handles.pop_front());
      header.data = cases[index].data;
      header.frame_len = cases[index].frame_len;
      header.port = PORT_WIDTH'(port);
      header.mac_error = cases[index].mac_error;
      u_hdr.push(header, $urandom_range(2));
      sent++;
    end
  end
  drain();
  u_res.set_ready_percent(100);
  wait_empty();
  check_counters("cases", 1'b1);
  measure("case_frames_sent", $sformatf("%0d", sent));
endtask
