// Pile-up weighting unit testbench
`include "dv/unit/dpf_cand_checker.sv"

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

  logic signed [Z0_W-1:0] vertex_z0;
  logic vertex_empty;
  logic signed [Z0_W-1:0] lane_z0[LANES];
  logic lane_empty[LANES];
  bit checking = 0;

  dpf_cand_checker #(
      .LANES(LANES),
      .N_CAND(N_CAND),
      .LATENCY(PUPPI_LAT),
      .DEPTH(DEPTH),
      .MAX_REPORTS(MAX_REPORTS),
      .CHECK_REMOVED_PT(1'b0)
  ) u_checker (
      .clk(clk),
      .cycle(cycle),
      .checking(checking),
      .cands(cands.sink)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus listing printed with a failing record
  function automatic string stimulus_text(logic [REGION_W-1:0] region, logic bank, logic signed [Z0_W-1:0] z0,
                                          logic empty, dpf_cand_t entries[N_CAND]);
    string text;
    text = $sformatf("  stimulus region %0d bank %0d vertex z0 %0d empty %0d:\n", region, bank, int'(z0), empty);
    for (int s = 0; s < N_CAND; s++) begin
      if (entries[s].valid) text = {text, $sformatf("    slot %0d %s\n", s, u_checker.cand_text(entries[s]))};
    end
    return text;
  endfunction

  task automatic advance();
    @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) regions.valid[lane] = 1'b0;
    vertex.valid = 1'b0;
  endtask

  task automatic fatal_input(string what);
    $display("ERROR: %s", what);
    $display("%0d passed, %0d failed", u_checker.passed, u_checker.failed + 1);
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
          while (!u_checker.idle()) advance();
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
          dpf_cand_t entries[N_CAND];
          string error;
          if ($fscanf(stim_fd, " %d %s %h %d %h %h", lane, name, region, last, tag, trunc) != 6 || lane >= LANES) begin
            fatal_input("bad R line");
          end
          regions.valid[lane] = 1'b1;
          regions.region[lane] = region;
          regions.last[lane] = last[0];
          regions.tag[lane] = tag;
          regions.trunc[lane] = trunc;
          for (int s = 0; s < N_CAND; s++) begin
            dpf_cand_t entry;
            if ($fscanf(stim_fd, " %h", entry) != 1) fatal_input("short candidate list");
            entries[s] = entry;
            regions.cand[lane][s] = entry;
          end
          if (int'(region) == lane) begin
            lane_z0[lane] = vertex_z0;
            lane_empty[lane] = vertex_empty;
          end
          error = u_checker.expect_record(exp_fd, lane, name,
                                          stimulus_text(region, tag.bank, lane_z0[lane], lane_empty[lane], entries));
          if (error != "") fatal_input(error);
        end
        "E": done = 1;
        default: fatal_input($sformatf("unknown stimulus line '%c'", kind));
      endcase
      if (cycle > TIMEOUT_CYCLES) fatal_input("timeout");
    end

    advance();
    while (!u_checker.idle()) advance();
    repeat (TAIL_CYCLES) advance();

    if (u_checker.records == 0) fatal_input("no records in the stimulus");
    if (!u_checker.summary()) $fatal(1, "pile-up weighting unit test failed");
    $finish;
  end

endmodule
