// Unit testbench of dpf_tf_front
`timescale 1ns / 1ps

module tb_front
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT   = 16,
    parameter int unsigned N_PHI   = 32,
    parameter int unsigned N_STUBS = 64
);

  localparam int START_DELAY = READOUT_START - ALIGN_START;
  localparam int STAT_DELAY = FRONT_STAT_CYCLE - ALIGN_START;
  localparam int MAX_REPORTS = 40;
  localparam int HALF = N_QPT / 2;

  typedef struct {
    int column;
    int row;
    int hits[N_LAYERS];
    int ids[N_LAYERS][IDS_PER_CELL];
  } cand_t;

  typedef struct {
    int first_cycle;
    int bank;
    int excess;
    int overflow;
    int candidates[N_LANES];
    int truncated[N_LANES];
    bit has_counts;
    logic [63:0] word[N_LAYERS][MAX_LINK_OBJ];
    bit present[N_LAYERS][MAX_LINK_OBJ];
    int store_buffer;
  } event_t;

  typedef struct {
    bit valid;
    int event_index;
    int lane;
    cand_t cand;
  } fetch_t;

  logic clk = 1'b0;
  logic rst = 1'b1;

  dpf_lane_if #(.LINKS(N_LAYERS)) lanes ();
  dpf_tf_cfg_if cfg ();
  dpf_tf_cand_if cand0 ();
  dpf_tf_cand_if cand1 ();
  dpf_tf_fetch_if fetch0 ();
  dpf_tf_fetch_if fetch1 ();
  dpf_tf_front_if front ();

  dpf_tf_front #(
      .N_QPT  (N_QPT),
      .N_PHI  (N_PHI),
      .N_STUBS(N_STUBS)
  ) u_front (
      .clk(clk),
      .rst(rst),
      .lanes(lanes),
      .cfg(cfg),
      .cand0(cand0),
      .cand1(cand1),
      .fetch0(fetch0),
      .fetch1(fetch1),
      .front(front)
  );

  always #5 clk = ~clk;

  event_t events[$];
  int reset_from[$];
  int reset_to[$];
  cand_t expected[$][N_LANES][$];
  logic [TF_CFG_WORDS-1:0][31:0] bank_words[2];
  int end_cycle;
  bit smoke = 1'b0;
  int passed = 0;
  int failed = 0;
  longint total_sent = 0;
  longint total_overflow = 0;
  longint total_excess = 0;
  int truncated_lanes = 0;

  function automatic void fail(input int cycle, input string text);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit in_reset(input int cycle);
    foreach (reset_from[i]) if (cycle >= reset_from[i] && cycle < reset_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // A core reset loses every event in flight, so an event's outputs are expected only up to the first reset
  // that meets it
  function automatic int cut_of(input int e);
    int cut;
    cut = events[e].first_cycle + STAT_DELAY + 1;
    foreach (reset_from[i]) begin
      if (reset_from[i] <= events[e].first_cycle + STAT_DELAY && reset_to[i] > events[e].first_cycle &&
          reset_from[i] < cut)
        cut = reset_from[i];
    end
    return cut;
  endfunction

  function automatic bit lost(input int e);
    return cut_of(e) <= events[e].first_cycle + STAT_DELAY;
  endfunction

  function automatic string cand_text(input cand_t cand);
    string text;
    text = $sformatf("column %0d row %0d", cand.column, cand.row);
    for (int l = 0; l < int'(N_LAYERS); l++) begin
      text = {text, $sformatf(" | %0d %0d %0d", cand.hits[l], cand.ids[l][0], cand.ids[l][1])};
    end
    return text;
  endfunction

  // Input files
  function automatic void load_stim(input string path);
    int fd;
    int code;
    string kind;
    int v[6];
    logic [63:0] word;
    event_t ev;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open stimulus %s", path);
    code = $fscanf(fd, "%s %d %d %d %d", kind, v[0], v[1], v[2], end_cycle);
    if (code != 5 || kind != "P") $fatal(1, "stimulus %s: bad header", path);
    if (v[0] != int'(N_QPT) || v[1] != int'(N_PHI) || v[2] != int'(N_STUBS))
      $fatal(
          1,
          "stimulus is for %0d x %0d with %0d stubs, bench is %0d x %0d with %0d",
          v[0],
          v[1],
          v[2],
          N_QPT,
          N_PHI,
          N_STUBS
      );
    for (int b = 0; b < 2; b++) bank_words[b] = dpf_tf_cfg_defaults(N_QPT);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "stimulus %s: unexpected end", path);
      if (kind == "END") break;
      if (kind == "K") begin
        code = $fscanf(fd, "%d %d %h", v[0], v[1], word);
        if (code != 3 || v[0] > 1 || v[1] >= int'(TF_CFG_WORDS)) $fatal(1, "stimulus: bad K line");
        bank_words[v[0]][v[1]] = word[31:0];
      end else if (kind == "R") begin
        code = $fscanf(fd, "%d %d", v[0], v[1]);
        if (code != 2 || v[1] <= v[0]) $fatal(1, "stimulus: bad R line");
        reset_from.push_back(v[0]);
        reset_to.push_back(v[1]);
      end else if (kind == "E") begin
        code = $fscanf(fd, "%d %d", v[0], v[1]);
        if (code != 2) $fatal(1, "stimulus: bad E line");
        ev = '{default: 0};
        ev.first_cycle = v[0];
        ev.bank = v[1];
        ev.store_buffer = -1;
        events.push_back(ev);
      end else if (kind == "S") begin
        code = $fscanf(fd, "%d %d %h", v[0], v[1], word);
        if (code != 3 || events.size() == 0 || v[0] >= int'(N_LAYERS) || v[1] >= int'(MAX_LINK_OBJ))
          $fatal(1, "stimulus: bad S line");
        events[$].word[v[0]][v[1]] = word;
        events[$].present[v[0]][v[1]] = 1'b1;
      end else begin
        $fatal(1, "stimulus: unknown line kind %s", kind);
      end
    end
    $fclose(fd);
  endfunction

  function automatic void load_exp(input string path);
    int fd;
    int code;
    string kind;
    int v[8];
    cand_t cand;
    event_t ev;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open expected file %s", path);
    for (int e = 0; e < events.size(); e++) expected.push_back('{default: '{}});
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "expected file %s: unexpected end", path);
      if (kind == "END") break;
      if (kind == "C") begin
        code = $fscanf(fd, "%d %d %d %d", v[0], v[1], cand.column, cand.row);
        if (code != 4 || v[0] >= events.size() || v[1] >= int'(N_LANES)) $fatal(1, "expected file: bad C line");
        for (int l = 0; l < int'(N_LAYERS); l++) begin
          code = $fscanf(fd, "%d %d %d", cand.hits[l], cand.ids[l][0], cand.ids[l][1]);
          if (code != 3) $fatal(1, "expected file: bad C line");
        end
        expected[v[0]][v[1]].push_back(cand);
      end else if (kind == "N") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5], v[6]);
        if (code != 7 || v[0] >= events.size()) $fatal(1, "expected file: bad N line");
        ev = events[v[0]];
        ev.excess = v[1];
        ev.overflow = v[2];
        ev.candidates = '{v[3], v[4]};
        ev.truncated = '{v[5], v[6]};
        ev.has_counts = 1'b1;
        events[v[0]] = ev;
      end else begin
        $fatal(1, "expected file: unknown line kind %s", kind);
      end
    end
    $fclose(fd);
  endfunction

  // Drive
  // Lane words and fetch requests outside their use get noise, so the front must qualify them itself.
  function automatic void drive_lanes(input int cycle);
    lanes.first = 1'b0;
    lanes.last  = 1'b0;
    lanes.index = 6'($urandom);
    lanes.valid = '0;
    for (int l = 0; l < int'(N_LAYERS); l++) lanes.word[l] = {$urandom, $urandom};
    lanes.event_id = EVENT_ID_W'($urandom);
    lanes.bx = BX_W'($urandom);
    lanes.bank = 1'($urandom);
    lanes.epoch = EPOCH_W'($urandom);
    lanes.id_learned = 1'($urandom);
    lanes.link_flags = '0;
    lanes.timing_err = 1'b0;
    lanes.drops = '0;
    lanes.major_valid = 1'b0;
    lanes.major_id = '0;
    foreach (events[e]) begin
      int index;
      index = cycle - events[e].first_cycle;
      if (index >= 0 && index < int'(MAX_LINK_OBJ)) begin
        lanes.first = index == 0;
        lanes.last  = index == int'(MAX_LINK_OBJ) - 1;
        lanes.index = 6'(index);
        lanes.bank  = 1'(events[e].bank);
        for (int l = 0; l < int'(N_LAYERS); l++) begin
          lanes.valid[l] = events[e].present[l][index];
          if (events[e].present[l][index]) lanes.word[l] = events[e].word[l][index];
        end
      end
    end
  endfunction

  fetch_t fetch_request[N_LANES];
  fetch_t fetch_driven [N_LANES];
  fetch_t fetch_check  [N_LANES];

  function automatic void drive_fetch(input int lane, input fetch_t request);
    logic [1:0] buffer;
    logic [N_LAYERS-1:0][IDS_PER_CELL-1:0][STUB_ID_W-1:0] id;
    buffer = 2'($urandom);
    id = $bits(id)'({$urandom, $urandom, $urandom});
    if (request.valid) begin
      buffer = 2'(events[request.event_index].store_buffer);
      for (int l = 0; l < int'(N_LAYERS); l++) begin
        for (int k = 0; k < int'(IDS_PER_CELL); k++) begin
          if (request.cand.hits[l] > k) id[l][k] = STUB_ID_W'(request.cand.ids[l][k]);
        end
      end
    end
    if (lane == 0) begin
      fetch0.buffer = buffer;
      fetch0.id = id;
    end else begin
      fetch1.buffer = buffer;
      fetch1.id = id;
    end
  endfunction

  // Check
  int lane_seen[$][N_LANES];
  int lane_event[N_LANES] = '{-1, -1};
  cand_t last_cand[N_LANES];

  function automatic cand_t seen_cand(input int lane);
    cand_t cand;
    dpf_tf_cell_t [N_LAYERS-1:0] cells;
    cells = (lane == 0) ? cand0.cells : cand1.cells;
    cand.column = (lane == 0) ? int'(cand0.column) : int'(cand1.column);
    cand.row = (lane == 0) ? int'(cand0.row) : int'(cand1.row);
    for (int l = 0; l < int'(N_LAYERS); l++) begin
      cand.hits[l]   = int'(cells[l].hits);
      cand.ids[l][0] = int'(cells[l].ids[0]);
      cand.ids[l][1] = int'(cells[l].ids[1]);
    end
    return cand;
  endfunction

  // IDs past the hit count are not defined, so only the filled ones are compared
  function automatic bit same_cand(input cand_t a, input cand_t b);
    if (a.column != b.column || a.row != b.row) return 1'b0;
    for (int l = 0; l < int'(N_LAYERS); l++) begin
      if (a.hits[l] != b.hits[l]) return 1'b0;
      for (int k = 0; k < int'(IDS_PER_CELL); k++) begin
        if (a.hits[l] > k && a.ids[l][k] != b.ids[l][k]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int min_layers_of(input int bank);
    dpf_tf_cfg_t decoded;
    decoded = dpf_tf_cfg_decode(bank_words[bank]);
    if (decoded.min_layers < 4) return 4;
    if (decoded.min_layers > 6) return 6;
    return int'(decoded.min_layers);
  endfunction

  // Walk order position of a column, so the lane order can be checked without expected values
  function automatic int walk_of(input int lane, input int column);
    return (lane == 0) ? HALF - 1 - column : column - HALF;
  endfunction

  function automatic void check_cand(input int cycle, input int lane);
    logic start;
    logic valid;
    logic [1:0] store_buffer;
    logic bank;
    int e;
    int n;
    cand_t cand;
    int layers;
    start = (lane == 0) ? cand0.start : cand1.start;
    valid = (lane == 0) ? cand0.valid : cand1.valid;
    store_buffer = (lane == 0) ? cand0.store_buffer : cand1.store_buffer;
    bank = (lane == 0) ? cand0.bank : cand1.bank;

    // Start exactly READOUT_START after the slot start
    e = -1;
    foreach (events[i]) if (events[i].first_cycle + START_DELAY == cycle && cycle < cut_of(i)) e = i;
    if (e >= 0) begin
      if (start !== 1'b1) fail(cycle, $sformatf("lane %0d: no start for event %0d", lane, e));
      else passed++;
      lane_event[lane] = e;
      if (events[e].store_buffer < 0) events[e].store_buffer = int'(store_buffer);
      else if (events[e].store_buffer != int'(store_buffer))
        fail(cycle, $sformatf(
             "lane %0d: event %0d store buffer %0d, other lane %0d", lane, e, store_buffer, events[e].store_buffer));
    end else if (start !== 1'b0) begin
      fail(cycle, $sformatf("lane %0d: start where no event starts", lane));
    end

    if (valid !== 1'b1) begin
      if (valid !== 1'b0) fail(cycle, $sformatf("lane %0d: valid is %b", lane, valid));
      return;
    end
    e = lane_event[lane];
    if (e < 0) begin
      fail(cycle, $sformatf("lane %0d: candidate before any start", lane));
      return;
    end
    n = lane_seen[e][lane];
    lane_seen[e][lane]++;
    cand = seen_cand(lane);

    // Timing, context and order
    if (cycle != events[e].first_cycle + START_DELAY + n)
      fail(cycle, $sformatf("lane %0d: candidate %0d of event %0d is not contiguous from start", lane, n, e));
    if (n >= int'(LANE_TRACKS)) fail(cycle, $sformatf("lane %0d: candidate %0d past the limit", lane, n));
    if (int'(bank) != events[e].bank || int'(store_buffer) != events[e].store_buffer)
      fail(cycle, $sformatf(
           "lane %0d: bank %0d store buffer %0d, expected bank %0d store buffer %0d",
           lane,
           bank,
           store_buffer,
           events[e].bank,
           events[e].store_buffer
           ));
    if (walk_of(lane, cand.column) < 0 || walk_of(lane, cand.column) >= HALF || cand.row >= int'(N_PHI))
      fail(cycle, $sformatf("lane %0d: cell outside the lane: %s", lane, cand_text(cand)));
    if (n > 0 && {walk_of(lane, cand.column), cand.row} <= {walk_of(lane, last_cand[lane].column), last_cand[lane].row})
      fail(cycle, $sformatf("lane %0d: %s after %s is out of order", lane, cand_text(cand), cand_text(last_cand[lane])
           ));
    last_cand[lane] = cand;
    layers = 0;
    foreach (cand.hits[l]) begin
      if (cand.hits[l] > 0) layers++;
      if (cand.hits[l] >= 2 && cand.ids[l][0] >= cand.ids[l][1])
        fail(cycle, $sformatf("lane %0d: IDs out of order: %s", lane, cand_text(cand)));
    end
    if (layers < min_layers_of(events[e].bank))
      fail(cycle, $sformatf("lane %0d: not a candidate: %s", lane, cand_text(cand)));

    // Expected candidate
    if (!smoke) begin
      if (n >= expected[e][lane].size()) begin
        fail(cycle, $sformatf("lane %0d event %0d: unexpected candidate %0d: %s", lane, e, n, cand_text(cand)));
      end else if (!same_cand(expected[e][lane][n], cand)) begin
        fail(cycle, $sformatf(
             "lane %0d event %0d candidate %0d: expected %s, seen %s",
             lane,
             e,
             n,
             cand_text(
                 expected[e][lane][n]
             ),
             cand_text(
                 cand
             )
             ));
      end else begin
        passed++;
      end
    end

    // Fetch the candidate's stubs in the next cycle
    fetch_request[lane] = '{valid: 1'b1, event_index: e, lane: lane, cand: cand};
  endfunction

  function automatic void check_fetch(input int cycle, input int lane);
    fetch_t request;
    dpf_tf_stub_t [N_LAYERS-1:0][IDS_PER_CELL-1:0] stubs;
    request = fetch_check[lane];
    if (!request.valid) return;
    stubs = (lane == 0) ? fetch0.stub : fetch1.stub;
    for (int l = 0; l < int'(N_LAYERS); l++) begin
      for (int k = 0; k < int'(IDS_PER_CELL); k++) begin
        if (request.cand.hits[l] > k) begin
          int id;
          logic [63:0] word;
          dpf_tf_stub_t stub;
          id = request.cand.ids[l][k];
          word = events[request.event_index].word[l][id];
          stub.r = word[STUB_R_LSB+:STUB_R_W];
          stub.phi = word[STUB_PHI_LSB+:STUB_PHI_W];
          stub.z = word[STUB_Z_LSB+:STUB_Z_W];
          if (!events[request.event_index].present[l][id] || id >= int'(N_STUBS))
            fail(cycle, $sformatf("lane %0d: cell holds ID %0d of layer %0d, which was not kept", lane, id, l));
          else if (stubs[l][k] !== stub)
            fail(cycle, $sformatf(
                 "lane %0d: fetch of layer %0d ID %0d: expected %h, seen %h", lane, l, id, stub, stubs[l][k]));
          else passed++;
        end
      end
    end
  endfunction

  function automatic void check_counts(input int cycle);
    int e;
    e = -1;
    foreach (events[i]) if (events[i].first_cycle + STAT_DELAY == cycle && !lost(i)) e = i;
    if (e < 0) begin
      if (front.valid !== 1'b0) fail(cycle, "front.valid where no event ends");
      return;
    end
    if (front.valid !== 1'b1) begin
      fail(cycle, $sformatf("no front.valid for event %0d", e));
      return;
    end

    // Balance of each lane against what it sent
    total_overflow += longint'(front.overflow);
    total_excess += longint'(front.excess);
    for (int k = 0; k < int'(N_LANES); k++) begin
      int sent;
      sent = lane_seen[e][k];
      total_sent += longint'(sent);
      if (front.truncated[k] != 0) truncated_lanes++;
      if (int'(front.candidates[k]) != sent + int'(front.truncated[k]) ||
          (int'(front.truncated[k]) > 0 && sent != int'(LANE_TRACKS)))
        fail(cycle, $sformatf(
             "event %0d lane %0d: %0d candidates, %0d truncated, %0d sent",
             e,
             k,
             front.candidates[k],
             front.truncated[k],
             sent
             ));
      else passed++;
    end

    if (!smoke) begin
      if (!events[e].has_counts) begin
        fail(cycle, $sformatf("event %0d has no expected counts", e));
      end else if (int'(front.excess) != events[e].excess || int'(front.overflow) != events[e].overflow ||
                   int'(front.candidates[0]) != events[e].candidates[0] ||
                   int'(front.candidates[1]) != events[e].candidates[1] ||
                   int'(front.truncated[0]) != events[e].truncated[0] ||
                   int'(front.truncated[1]) != events[e].truncated[1]) begin
        fail(cycle, $sformatf(
             "event %0d counts: expected excess %0d overflow %0d candidates %0d %0d truncated %0d %0d, seen %0d %0d %0d %0d %0d %0d",
             e,
             events[e].excess,
             events[e].overflow,
             events[e].candidates[0],
             events[e].candidates[1],
             events[e].truncated[0],
             events[e].truncated[1],
             front.excess,
             front.overflow,
             front.candidates[0],
             front.candidates[1],
             front.truncated[0],
             front.truncated[1]
             ));
      end else begin
        passed++;
      end
      for (int k = 0; k < int'(N_LANES); k++) begin
        if (lane_seen[e][k] != expected[e][k].size() && lane_seen[e][k] < int'(LANE_TRACKS))
          fail(cycle, $sformatf(
               "event %0d lane %0d: %0d candidates sent, %0d expected", e, k, lane_seen[e][k], expected[e][k].size()));
      end
    end
  endfunction

  // Main loop
  initial begin
    string stim_path;
    string exp_path;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    load_stim(stim_path);
    if ($value$plusargs("exp=%s", exp_path)) begin
      load_exp(exp_path);
    end else if ($test$plusargs("smoke")) begin
      smoke = 1'b1;
    end else begin
      $fatal(1, "missing +exp=FILE, or +smoke for a run without expected values");
    end
    if (events.size() == 0) $fatal(1, "stimulus has no event");
    for (int e = 0; e < events.size(); e++) lane_seen.push_back('{0, 0});
    $display("tb_front: %0d x %0d, %0d stubs, %0d events", N_QPT, N_PHI, N_STUBS, events.size());
    if (smoke) $display("tb_front: smoke run without expected values");

    for (int b = 0; b < 2; b++) cfg.bank[b] = dpf_tf_cfg_decode(bank_words[b]);
    fetch_request = '{default: '{valid: 1'b0, default: 0}};
    fetch_driven  = fetch_request;
    fetch_check   = fetch_request;

    for (int cycle = 0; cycle <= end_cycle; cycle++) begin
      @(posedge clk);
      #1;
      rst = cycle < 8 || in_reset(cycle);
      drive_lanes(cycle);
      for (int k = 0; k < int'(N_LANES); k++) begin
        fetch_check[k]  = fetch_driven[k];
        fetch_driven[k] = fetch_request[k];
        drive_fetch(k, fetch_driven[k]);
        fetch_request[k].valid = 1'b0;
      end
      @(negedge clk);
      if (rst) begin
        lane_event = '{-1, -1};
      end else begin
        for (int k = 0; k < int'(N_LANES); k++) begin
          check_fetch(cycle, k);
          check_cand(cycle, k);
        end
        check_counts(cycle);
      end
    end

    foreach (events[e]) begin
      if (events[e].first_cycle + STAT_DELAY > end_cycle && !lost(e))
        fail(end_cycle, $sformatf("event %0d not finished", e));
    end
    $display("tb_front: %0d candidates sent, %0d truncated lanes, %0d cell overflows, %0d excess stubs", total_sent,
             truncated_lanes, total_overflow, total_excess);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_front failed");
    $finish;
  end

endmodule
