// Pile-up weighting unit testbench
module tb_puppi
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24
);
  localparam int unsigned N_HAD = 16;
  localparam int unsigned N_EM = 12;
  localparam int unsigned N_MU = 4;
  localparam int unsigned LANES = dpf_lanes(N_REGIONS);
  localparam int unsigned N_CAND = N_TRK + N_HAD + N_EM + N_MU;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned MAX_REPORTS = 4;
  localparam int unsigned TAIL_CYCLES = 80;
  localparam int unsigned TIMEOUT_CYCLES = 5_000_000;

  logic clk;
  logic rst;
  int cycle;

  dpf_cfg_if cfg ();
  dpf_vertex_if vertex ();
  dpf_cand_if #(
      .LANES (LANES),
      .N_CAND(N_CAND)
  ) regions ();
  dpf_cand_if #(
      .LANES (LANES),
      .N_CAND(N_CAND)
  ) cands ();

  dpf_puppi #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .cfg(cfg.sink),
      .vertex(vertex.sink),
      .cands_in(regions.sink),
      .cands_out(cands.source)
  );

  // Expected records in flight, one ring per lane
  int exp_due[LANES][DEPTH];
  int exp_number[LANES][DEPTH];
  string exp_name[LANES][DEPTH];
  logic [REGION_W-1:0] exp_region[LANES][DEPTH];
  logic exp_last[LANES][DEPTH];
  dpf_tag_t exp_tag[LANES][DEPTH];
  logic [COUNT_W-1:0] exp_trunc[LANES][DEPTH];
  logic [COUNT_W-1:0] exp_pileup[LANES][DEPTH];
  dpf_cand_t exp_cand[LANES][DEPTH][N_CAND];
  dpf_cand_t stim_cand[LANES][DEPTH][N_CAND];
  logic signed [Z0_W-1:0] stim_z0[LANES][DEPTH];
  logic stim_empty[LANES][DEPTH];
  logic signed [Z0_W-1:0] vertex_z0;
  logic vertex_empty;
  logic signed [Z0_W-1:0] lane_z0[LANES];
  logic lane_empty[LANES];
  int wr_ptr[LANES];
  int rd_ptr[LANES];

  int passed = 0;
  int failed = 0;
  int reports = 0;
  int records = 0;
  bit checking = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string cand_text(dpf_cand_t c);
    int eta = int'($signed(c.eta));
    int z0 = int'($signed(c.z0));
    return $sformatf("v%0d t%0d halo%0d rm%0d n%0d pt %0d eta %0d phi %0d z0 %0d", c.valid, c.ctype, c.halo,
                     c.removed, c.nobj, c.pt, eta, c.phi, z0);
  endfunction

  // Candidates match on every field of a valid slot, and on valid alone otherwise. The pT of a removed candidate
  // is not checked because the sorter drops it and the specification does not fix it.
  function automatic bit cand_match(dpf_cand_t expected, dpf_cand_t seen);
    if (expected.valid !== 1'b1) return seen.valid === 1'b0;
    if (expected.removed === 1'b1) begin
      seen.pt = expected.pt;
    end
    return seen === expected;
  endfunction

  task automatic report(int lane, int slot_index, string what);
    if (reports < MAX_REPORTS) begin
      $display("FAIL cycle %0d lane %0d record %0d case %s: %s", cycle, lane, exp_number[lane][slot_index],
               exp_name[lane][slot_index], what);
    end
  endtask

  task automatic report_stimulus(int lane, int slot_index);
    if (reports < MAX_REPORTS) begin
      $display("  stimulus region %0d bank %0d vertex z0 %0d empty %0d:", exp_region[lane][slot_index],
               exp_tag[lane][slot_index].bank, int'(stim_z0[lane][slot_index]), stim_empty[lane][slot_index]);
      for (int s = 0; s < N_CAND; s++) begin
        if (stim_cand[lane][slot_index][s].valid) begin
          $display("    slot %0d %s", s, cand_text(stim_cand[lane][slot_index][s]));
        end
      end
    end
  endtask

  // Output check
  always @(negedge clk) begin
    if (checking) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int head;
        bit due;
        head = rd_ptr[lane] % DEPTH;
        due = rd_ptr[lane] != wr_ptr[lane] && exp_due[lane][head] == cycle;
        if (due) begin
          bit ok;
          ok = 1;
          if (cands.valid[lane] !== 1'b1) begin
            report(lane, head, "no output record in its cycle");
            ok = 0;
          end else begin
            if (cands.region[lane] !== exp_region[lane][head] || cands.last[lane] !== exp_last[lane][head] ||
                cands.tag[lane] !== exp_tag[lane][head] || cands.trunc[lane] !== exp_trunc[lane][head] ||
                cands.pileup[lane] !== exp_pileup[lane][head]) begin
              report(lane, head, $sformatf(
                     "record fields: expected region %0d last %0d tag %h trunc %0d pileup %0d, seen %0d %0d %h %0d %0d",
                     exp_region[lane][head], exp_last[lane][head], exp_tag[lane][head], exp_trunc[lane][head],
                     exp_pileup[lane][head], cands.region[lane], cands.last[lane], cands.tag[lane],
                     cands.trunc[lane], cands.pileup[lane]));
              ok = 0;
            end
            for (int s = 0; s < N_CAND; s++) begin
              if (!cand_match(exp_cand[lane][head][s], cands.cand[lane][s])) begin
                report(lane, head, $sformatf("slot %0d expected %s, seen %s", s, cand_text(exp_cand[lane][head][s]),
                                             cand_text(cands.cand[lane][s])));
                ok = 0;
              end
            end
          end
          if (ok) begin
            passed++;
          end else begin
            report_stimulus(lane, head);
            failed++;
            reports++;
          end
          rd_ptr[lane]++;
        end else if (cands.valid[lane] !== 1'b0) begin
          if (reports < MAX_REPORTS) $display("FAIL cycle %0d lane %0d: output valid %b with no record due", cycle,
                                              lane, cands.valid[lane]);
          failed++;
          reports++;
        end
      end
    end
  end

  function automatic bit idle();
    for (int lane = 0; lane < LANES; lane++) begin
      if (rd_ptr[lane] != wr_ptr[lane]) return 0;
    end
    return 1;
  endfunction

  task automatic advance();
    @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) regions.valid[lane] = 1'b0;
    vertex.valid = 1'b0;
  endtask

  task automatic fatal_input(string what);
    $display("ERROR: %s", what);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "unusable input");
  endtask

  // Stimulus
  initial begin
    string stim_path;
    string exp_path;
    int stim_fd;
    int exp_fd;
    int n;
    byte kind;
    bit done;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("exp=%s", exp_path)) begin
      fatal_input("missing +stim= or +exp=");
    end
    stim_fd = $fopen(stim_path, "r");
    exp_fd = $fopen(exp_path, "r");
    if (stim_fd == 0 || exp_fd == 0) fatal_input($sformatf("cannot open %s or %s", stim_path, exp_path));

    cycle = 0;
    rst = 1'b1;
    cfg.bank[0] = dpf_cfg_default(N_REGIONS);
    cfg.bank[1] = dpf_cfg_default(N_REGIONS);
    cfg.active_bank = 1'b0;
    cfg.epoch = '0;
    vertex.valid = 1'b0;
    vertex.event_id = '0;
    vertex.z0 = '0;
    vertex.empty = 1'b1;
    vertex_z0 = '0;
    vertex_empty = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      regions.valid[lane] = 1'b0;
      regions.pileup[lane] = '0;
      wr_ptr[lane] = 0;
      rd_ptr[lane] = 0;
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;
    checking = 1;

    done = 0;
    while (!done) begin
      n = $fscanf(stim_fd, " %c", kind);
      if (n != 1) fatal_input("stimulus ends without E");
      case (kind)
        "P": begin
          advance();
          while (!idle()) advance();
        end
        "W": begin
          int bank;
          logic [CFG_ADDR_W-1:0] index;
          logic [31:0] word;
          if ($fscanf(stim_fd, " %d %h %h", bank, index, word) != 3) fatal_input("bad W line");
          cfg.bank[bank] = dpf_cfg_write(cfg.bank[bank], index, word);
        end
        "S": begin
          int gap;
          if ($fscanf(stim_fd, " %d", gap) != 1 || gap < 1) fatal_input("bad S line");
          repeat (gap) advance();
        end
        "V": begin
          logic [Z0_W-1:0] z0;
          int empty;
          logic [EVENT_ID_W-1:0] event_id;
          if ($fscanf(stim_fd, " %h %d %h", z0, empty, event_id) != 3) fatal_input("bad V line");
          vertex.valid = 1'b1;
          vertex.z0 = z0;
          vertex.empty = empty[0];
          vertex.event_id = event_id;
          vertex_z0 = z0;
          vertex_empty = empty[0];
        end
        "R": begin
          int lane;
          string name;
          logic [REGION_W-1:0] region;
          int last;
          dpf_tag_t tag;
          logic [COUNT_W-1:0] trunc;
          int exp_lane;
          int exp_last_value;
          int slot_index;
          if ($fscanf(stim_fd, " %d %s %h %d %h %h", lane, name, region, last, tag, trunc) != 6 || lane >= LANES) begin
            fatal_input("bad R line");
          end
          if (wr_ptr[lane] - rd_ptr[lane] >= DEPTH) fatal_input("more records in flight than the ring holds");
          slot_index = wr_ptr[lane] % DEPTH;
          regions.valid[lane] = 1'b1;
          regions.region[lane] = region;
          regions.last[lane] = last[0];
          regions.tag[lane] = tag;
          regions.trunc[lane] = trunc;
          for (int s = 0; s < N_CAND; s++) begin
            dpf_cand_t entry;
            if ($fscanf(stim_fd, " %h", entry) != 1) fatal_input("short candidate list");
            stim_cand[lane][slot_index][s] = entry;
            regions.cand[lane][s] = entry;
          end
          if (int'(region) == lane) begin
            lane_z0[lane] = vertex_z0;
            lane_empty[lane] = vertex_empty;
          end
          stim_z0[lane][slot_index] = lane_z0[lane];
          stim_empty[lane][slot_index] = lane_empty[lane];

          if ($fscanf(exp_fd, " X %d %h %d %h %h %h", exp_lane, exp_region[lane][slot_index], exp_last_value,
                      exp_tag[lane][slot_index], exp_trunc[lane][slot_index], exp_pileup[lane][slot_index]) != 6 ||
              exp_lane != lane) begin
            fatal_input("expected file out of step with the stimulus");
          end
          exp_last[lane][slot_index] = exp_last_value[0];
          for (int s = 0; s < N_CAND; s++) begin
            dpf_cand_t c;
            if ($fscanf(exp_fd, " %h", c) != 1) fatal_input("short expected slot list");
            exp_cand[lane][slot_index][s] = c;
          end
          exp_due[lane][slot_index] = cycle + PUPPI_LAT;
          exp_number[lane][slot_index] = records;
          exp_name[lane][slot_index] = name;
          records++;
          wr_ptr[lane]++;
        end
        "E": done = 1;
        default: fatal_input($sformatf("unknown stimulus line '%c'", kind));
      endcase
      if (cycle > TIMEOUT_CYCLES) fatal_input("timeout");
    end

    advance();
    while (!idle()) advance();
    repeat (TAIL_CYCLES) advance();

    if (records == 0) fatal_input("no records in the stimulus");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != records) $fatal(1, "pile-up weighting unit test failed");
    $finish;
  end

endmodule
