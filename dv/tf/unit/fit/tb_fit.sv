// Fit lane unit testbench
module tb_fit
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
);
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned DRAIN_CYCLES = FIT_LAT + 4;
  localparam int unsigned RESET_CYCLES = 4;

  typedef struct {
    int cycle;
    int line;
    int outcome;
    logic [63:0] word;
  } expect_t;

  logic clk;
  logic rst;
  int   cycle;

  dpf_tf_cand_if cand ();
  dpf_tf_fetch_if fetch ();
  dpf_tf_cfg_if cfg ();
  dpf_tf_track_if track ();

  dpf_tf_fit_lane #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_dut (
      .clk  (clk),
      .rst  (rst),
      .cand (cand.sink),
      .fetch(fetch.requester),
      .cfg  (cfg.sink),
      .track(track.source)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stub store, read in the cycle after the request
  dpf_tf_stub_t store[STORE_BUFFERS][N_LAYERS][1 << STUB_ID_W];

  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LAYERS; l++) begin
      for (int i = 0; i < IDS_PER_CELL; i++) fetch.stub[l][i] <= store[fetch.buffer][l][fetch.id[l][i]];
    end
  end

  // Expected results
  expect_t expected[$];
  int start_cycles[$];
  int passed = 0;
  int failed = 0;
  int reports = 0;

  function automatic void report(string text);
    failed++;
    if (reports < MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, text);
    reports++;
  endfunction

  function automatic string outcome_name(int outcome);
    case (outcome)
      0: return "kept";
      1: return "rejected";
      2: return "duplicate";
      default: return "none";
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      bit want_start;
      bit want_valid;
      int seen;
      want_start = start_cycles.size() > 0 && start_cycles[0] + int'(FIT_LAT) == cycle;
      if (want_start) void'(start_cycles.pop_front());
      if (track.start !== want_start) report($sformatf("track.start %b, expected %b", track.start, want_start));

      want_valid = expected.size() > 0 && expected[0].cycle + int'(FIT_LAT) == cycle;
      seen = track.kept === 1'b1 ? 0 : track.rejected === 1'b1 ? 1 : track.duplicate === 1'b1 ? 2 : 3;
      if (!want_valid) begin
        if (track.valid !== 1'b0) report($sformatf("track.valid %b without a candidate", track.valid));
      end else begin
        expect_t e;
        e = expected.pop_front();
        if (track.valid !== 1'b1) begin
          report($sformatf("stimulus line %0d: no result", e.line));
        end else if ($countones({track.kept, track.rejected, track.duplicate}) != 1 || seen != e.outcome) begin
          report($sformatf(
                 "stimulus line %0d: outcome %s (kept %b rejected %b duplicate %b), expected %s",
                 e.line,
                 outcome_name(
                     seen
                 ),
                 track.kept,
                 track.rejected,
                 track.duplicate,
                 outcome_name(
                     e.outcome
                 )
                 ));
        end else if (e.outcome == 0 && track.word !== e.word) begin
          report($sformatf("stimulus line %0d: word %016h, expected %016h", e.line, track.word, e.word));
        end else begin
          passed++;
        end
      end
    end
  end

  // Stimulus
  logic [TF_CFG_WORDS-1:0][31:0] words[2];
  int last_start;
  bit config_dirty;

  task automatic idle_inputs();
    cand.start = 1'b0;
    cand.valid = 1'b0;
    cand.column = '0;
    cand.row = '0;
    cand.cells = '0;
    cand.store_buffer = '0;
    cand.bank = 1'b0;
  endtask

  task automatic drain();
    while (expected.size() > 0 || start_cycles.size() > 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  initial begin
    string stim_path;
    string text;
    int fd;
    int line;
    int n;

    if (!$value$plusargs("stim=%s", stim_path)) begin
      $display("FAIL: no +stim file");
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    fd = $fopen(stim_path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", stim_path);
      $display("0 passed, 1 failed");
      $fatal(1);
    end

    for (int b = 0; b < 2; b++) begin
      words[b] = dpf_tf_cfg_defaults(N_QPT);
      cfg.bank[b] = dpf_tf_cfg_decode(words[b]);
    end
    idle_inputs();
    rst = 1'b1;
    cycle = 0;
    last_start = -1000;
    repeat (RESET_CYCLES) @(negedge clk);
    rst  = 1'b0;

    line = 0;
    while (!$feof(
        fd
    )) begin
      string kind;
      void'($fgets(text, fd));
      line++;
      if (text.len() < 2) continue;
      kind = text.substr(0, 0);

      if (kind == "C") begin
        int bank;
        int index;
        longint value;
        n = $sscanf(text, "C %d %d %d", bank, index, value);
        if (!config_dirty) drain();
        words[bank][index] = 32'(value);
        config_dirty = 1'b1;

      end else if (kind == "S") begin
        int buffer;
        int layer;
        int id;
        int r;
        int phi;
        int z;
        n = $sscanf(text, "S %d %d %d %d %d %d", buffer, layer, id, r, phi, z);
        store[buffer][layer][id] = '{r: STUB_R_W'(r), phi: STUB_PHI_W'(phi), z: STUB_Z_W'(z)};

      end else if (kind == "R") begin
        // Reset in the middle of the run: results in flight are lost
        int length;
        n   = $sscanf(text, "R %d", length);
        rst = 1'b1;
        expected.delete();
        start_cycles.delete();
        repeat (length) @(negedge clk);
        rst = 1'b0;

      end else if (kind == "E") begin
        int bank;
        int buffer;
        int count;
        n = $sscanf(text, "E %d %d %d", bank, buffer, count);
        if (config_dirty) begin
          for (int b = 0; b < 2; b++) cfg.bank[b] = dpf_tf_cfg_decode(words[b]);
          config_dirty = 1'b0;
        end
        while (cycle < last_start + int'(SLOT_CYCLES)) @(negedge clk);
        last_start = cycle;
        start_cycles.push_back(cycle);
        for (int k = 0; k < count || k == 0; k++) begin
          int column;
          int row;
          int hits[N_LAYERS];
          int ids[N_LAYERS][2];
          int outcome;
          logic [63:0] word;
          if (count > 0) begin
            void'($fgets(text, fd));
            line++;
            n = $sscanf(
                text,
                "K %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h",
                column,
                row,
                hits[0],
                ids[0][0],
                ids[0][1],
                hits[1],
                ids[1][0],
                ids[1][1],
                hits[2],
                ids[2][0],
                ids[2][1],
                hits[3],
                ids[3][0],
                ids[3][1],
                hits[4],
                ids[4][0],
                ids[4][1],
                hits[5],
                ids[5][0],
                ids[5][1],
                outcome,
                word
            );
            if (n != 22) begin
              report($sformatf("stimulus line %0d is malformed", line));
              continue;
            end
          end
          cand.start = k == 0;
          cand.valid = count > 0;
          cand.bank = bank[0];
          cand.store_buffer = 2'(buffer);
          if (count > 0) begin
            cand.column = 5'(column);
            cand.row = 6'(row);
            for (int l = 0; l < N_LAYERS; l++) begin
              cand.cells[l].hits   = HIT_W'(hits[l]);
              cand.cells[l].ids[0] = STUB_ID_W'(ids[l][0]);
              cand.cells[l].ids[1] = STUB_ID_W'(ids[l][1]);
            end
            expected.push_back('{cycle: cycle, line: line, outcome: outcome, word: word});
          end
          @(negedge clk);
          idle_inputs();
        end
      end
    end
    $fclose(fd);

    drain();
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (passed == 0) report("no result was checked");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
