// Linker unit testbench
`include "dv/unit/dpf_cand_checker.sv"

module tb_linker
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
  localparam int unsigned N_OBJ = N_CAND;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned MAX_REPORTS = 4;
  localparam int unsigned TAIL_CYCLES = 80;
  localparam int unsigned TIMEOUT_CYCLES = 5_000_000;

  logic clk;
  logic rst;
  int cycle;

  dpf_cfg_if cfg ();
  dpf_region_if #(
      .LANES(LANES),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM (N_EM),
      .N_MU (N_MU)
  ) regions ();
  dpf_cand_if #(
      .LANES (LANES),
      .N_CAND(N_CAND)
  ) cands ();

  dpf_linker #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .cfg(cfg.sink),
      .regions(regions.sink),
      .cands(cands.source)
  );

  bit checking = 0;

  dpf_cand_checker #(
      .LANES(LANES),
      .N_CAND(N_CAND),
      .LATENCY(LINK_LAT),
      .DEPTH(DEPTH),
      .MAX_REPORTS(MAX_REPORTS)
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

  function automatic string obj_text(dpf_robj_t o);
    int eta = int'($signed(o.obj.eta));
    int z0 = int'($signed(o.obj.z0));
    return $sformatf("home%0d pt %0d eta %0d phi %0d z0 %0d", o.home, o.obj.pt, eta, o.obj.phi, z0);
  endfunction

  function automatic string obj_kind(int i);
    if (i < N_TRK) return $sformatf("trk%0d", i);
    if (i < N_TRK + N_HAD) return $sformatf("had%0d", i - N_TRK);
    if (i < N_TRK + N_HAD + N_EM) return $sformatf("em%0d", i - N_TRK - N_HAD);
    return $sformatf("mu%0d", i - N_TRK - N_HAD - N_EM);
  endfunction

  // Stimulus listing printed with a failing record
  function automatic string stimulus_text(logic [REGION_W-1:0] region, logic bank, dpf_robj_t objects[N_OBJ]);
    string text;
    text = $sformatf("  stimulus region %0d bank %0d:\n", region, bank);
    for (int i = 0; i < N_OBJ; i++) begin
      if (objects[i].valid) text = {text, $sformatf("    %s %s\n", obj_kind(i), obj_text(objects[i]))};
    end
    return text;
  endfunction

  task automatic advance();
    @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) regions.valid[lane] = 1'b0;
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
    for (int lane = 0; lane < LANES; lane++) begin
      regions.valid[lane] = 1'b0;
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
        "R": begin
          int lane;
          string name;
          logic [REGION_W-1:0] region;
          int last;
          dpf_tag_t tag;
          logic [COUNT_W-1:0] trunc;
          dpf_robj_t objects[N_OBJ];
          string error;
          if ($fscanf(stim_fd, " %d %s %h %d %h %h", lane, name, region, last, tag, trunc) != 6 || lane >= LANES) begin
            fatal_input("bad R line");
          end
          regions.valid[lane] = 1'b1;
          regions.region[lane] = region;
          regions.last[lane] = last[0];
          regions.tag[lane] = tag;
          regions.trunc[lane] = trunc;
          for (int i = 0; i < N_OBJ; i++) begin
            dpf_robj_t entry;
            if ($fscanf(stim_fd, " %h", entry) != 1) fatal_input("short object list");
            objects[i] = entry;
            if (i < N_TRK) regions.trk[lane][i] = entry;
            else if (i < N_TRK + N_HAD) regions.had[lane][i-N_TRK] = entry;
            else if (i < N_TRK + N_HAD + N_EM) regions.em[lane][i-N_TRK-N_HAD] = entry;
            else regions.mu[lane][i-N_TRK-N_HAD-N_EM] = entry;
          end

          error = u_checker.expect_record(exp_fd, lane, name, stimulus_text(region, tag.bank, objects));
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
    if (!u_checker.summary()) $fatal(1, "linker unit test failed");
    $finish;
  end

endmodule
