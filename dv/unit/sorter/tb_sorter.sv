// Unit testbench of dpf_sorter with dpf_output
`timescale 1ns / 1ps

module tb_sorter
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
  localparam int MAX_REPORTS = 40;

  typedef struct {
    int cycle;
    int lane;
    int region;
    bit last;
    int trunc;
    int pileup;
    dpf_tag_t tag;
    int first;
    int count;
  } record_t;

  typedef struct {
    int slot;
    dpf_cand_t cand;
  } slot_cand_t;

  typedef struct {
    dpf_tag_t tag;
    dpf_causes_t causes;
  } done_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic [63:0] out_data;

  dpf_cand_if #(
      .LANES (LANES),
      .N_CAND(N_CAND)
  ) cands ();
  dpf_sorted_if sorted ();
  dpf_stat_if stat ();

  dpf_sorter #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU)
  ) u_sorter (
      .clk(clk),
      .rst(rst),
      .cands(cands),
      .sorted(sorted)
  );

  dpf_output u_output (
      .clk(clk),
      .rst(rst),
      .sorted(sorted),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
      .stat(stat)
  );

  always #5 clk = ~clk;

  record_t records[$];
  slot_cand_t slots[$];
  int reset_from[$];
  int reset_to[$];
  logic [63:0] exp_word[int];
  bit [1:0] exp_frame[int];
  done_t exp_done[int];
  int end_cycle;
  int passed = 0;
  int failed = 0;

  function automatic void fail(input int cycle, input string text);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  // Input files
  function automatic void load_stim(input string path);
    int fd;
    int code;
    string kind;
    record_t rec;
    slot_cand_t sc;
    int v[16];
    int regions;
    int tracks;
    int events;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open stimulus %s", path);
    code = $fscanf(fd, "%s %d %d %d %d", kind, regions, tracks, end_cycle, events);
    if (code != 5 || kind != "P") $fatal(1, "stimulus %s: bad header", path);
    if (regions != N_REGIONS || tracks != N_TRK)
      $fatal(1, "stimulus is for r%0d t%0d, bench is r%0d t%0d", regions, tracks, N_REGIONS, N_TRK);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "stimulus %s: unexpected end", path);
      if (kind == "E") break;
      if (kind == "R") begin
        code = $fscanf(fd, "%d %d", v[0], v[1]);
        if (code != 2) $fatal(1, "stimulus: bad R line");
        reset_from.push_back(v[0]);
        reset_to.push_back(v[1]);
      end else if (kind == "V") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5],
                       v[6], v[7], v[8], v[9], v[10], v[11], v[12], v[13], v[14], v[15]);
        if (code != 16) $fatal(1, "stimulus: bad V line after %0d records", records.size());
        rec.cycle = v[0];
        rec.lane = v[1];
        rec.region = v[2];
        rec.last = v[3] != 0;
        rec.trunc = v[4];
        rec.pileup = v[5];
        rec.count = v[6];
        rec.tag = '0;
        rec.tag.event_id = EVENT_ID_W'(v[7]);
        rec.tag.bx = BX_W'(v[8]);
        rec.tag.bank = v[9][0];
        rec.tag.epoch = EPOCH_W'(v[10]);
        rec.tag.link_flags = LINK_FLAGS_W'(v[11]);
        rec.tag.timing_err = v[12][0];
        rec.tag.id_learned = v[13][0];
        rec.tag.drops = COUNT_W'(v[14]);
        rec.tag.outside = COUNT_W'(v[15]);
        rec.first = slots.size();
        if (rec.lane >= int'(LANES)) $fatal(1, "stimulus: lane %0d out of range", rec.lane);
        for (int i = 0; i < rec.count; i++) begin
          code = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d", kind, v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7],
                         v[8]);
          if (code != 10 || kind != "C") $fatal(1, "stimulus: bad C line in record at cycle %0d", rec.cycle);
          if (v[0] >= int'(N_CAND)) $fatal(1, "stimulus: slot %0d out of range", v[0]);
          sc.slot = v[0];
          sc.cand.valid = 1'b1;
          sc.cand.ctype = dpf_ctype_e'(v[1][2:0]);
          sc.cand.halo = v[2][0];
          sc.cand.removed = v[3][0];
          sc.cand.nobj = v[4][1:0];
          sc.cand.pt = PT_W'(v[5]);
          sc.cand.eta = ETA_W'(v[6]);
          sc.cand.phi = PHI_W'(v[7]);
          sc.cand.z0 = Z0_W'(v[8]);
          slots.push_back(sc);
        end
        records.push_back(rec);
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
    int v[17];
    logic [63:0] word;
    done_t done;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open expected file %s", path);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "expected file %s: unexpected end", path);
      if (kind == "E") break;
      if (kind == "W") begin
        code = $fscanf(fd, "%d %d %d %h", v[0], v[1], v[2], word);
        if (code != 4) $fatal(1, "expected file: bad W line");
        exp_word[v[0]] = word;
        exp_frame[v[0]] = {v[1][0], v[2][0]};
      end else if (kind == "D") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5],
                       v[6], v[7], v[8], v[9], v[10], v[11], v[12], v[13], v[14], v[15], v[16]);
        if (code != 17) $fatal(1, "expected file: bad D line");
        done.tag = '0;
        done.tag.event_id = EVENT_ID_W'(v[1]);
        done.tag.bx = BX_W'(v[2]);
        done.tag.bank = v[3][0];
        done.tag.epoch = EPOCH_W'(v[4]);
        done.tag.link_flags = LINK_FLAGS_W'(v[5]);
        done.tag.timing_err = v[6][0];
        done.tag.id_learned = v[7][0];
        done.tag.drops = COUNT_W'(v[8]);
        done.tag.outside = COUNT_W'(v[9]);
        done.causes.drops = COUNT_W'(v[10]);
        done.causes.outside = COUNT_W'(v[11]);
        done.causes.regz_trunc = COUNT_W'(v[12]);
        done.causes.region_trunc = COUNT_W'(v[13]);
        done.causes.sector_trunc = COUNT_W'(v[14]);
        done.causes.pileup = COUNT_W'(v[15]);
        done.causes.boundary = COUNT_W'(v[16]);
        exp_done[v[0]] = done;
      end else begin
        $fatal(1, "expected file: unknown line kind %s", kind);
      end
    end
    $fclose(fd);
  endfunction

  // Drive
  function automatic dpf_cand_t junk_cand();
    return dpf_cand_t'($bits(dpf_cand_t)'({$urandom, $urandom}));
  endfunction

  function automatic bit in_reset(input int cycle);
    foreach (reset_from[i]) if (cycle >= reset_from[i] && cycle < reset_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Fields outside a valid cycle get noise, so the sorter must qualify everything with valid
  function automatic void drive_idle();
    for (int l = 0; l < int'(LANES); l++) begin
      cands.valid[l] = 1'b0;
      cands.last[l] = 1'($urandom);
      cands.region[l] = REGION_W'($urandom);
      cands.tag[l] = dpf_tag_t'($bits(dpf_tag_t)'({$urandom, $urandom, $urandom}));
      cands.trunc[l] = COUNT_W'($urandom);
      cands.pileup[l] = COUNT_W'($urandom);
      for (int s = 0; s < int'(N_CAND); s++) cands.cand[l][s] = junk_cand();
    end
  endfunction

  int next_record = 0;

  function automatic void drive_records(input int cycle);
    record_t rec;
    while (next_record < records.size() && records[next_record].cycle <= cycle) begin
      rec = records[next_record];
      next_record++;
      if (rec.cycle < cycle) $fatal(1, "stimulus records out of order at cycle %0d", rec.cycle);
      cands.valid[rec.lane] = 1'b1;
      cands.last[rec.lane] = rec.last;
      cands.region[rec.lane] = REGION_W'(rec.region);
      cands.tag[rec.lane] = rec.tag;
      cands.trunc[rec.lane] = COUNT_W'(rec.trunc);
      cands.pileup[rec.lane] = COUNT_W'(rec.pileup);
      for (int s = 0; s < int'(N_CAND); s++) begin
        cands.cand[rec.lane][s] = junk_cand();
        cands.cand[rec.lane][s].valid = 1'b0;
      end
      for (int i = rec.first; i < rec.first + rec.count; i++) cands.cand[rec.lane][slots[i].slot] = slots[i].cand;
    end
  endfunction

  // Check
  function automatic string causes_text(input dpf_causes_t causes);
    return $sformatf("drops %0d outside %0d regz %0d region %0d sector %0d pileup %0d boundary %0d", causes.drops,
                     causes.outside, causes.regz_trunc, causes.region_trunc, causes.sector_trunc, causes.pileup,
                     causes.boundary);
  endfunction

  function automatic void check(input int cycle);
    done_t done;
    if (exp_word.exists(cycle)) begin
      if (out_valid !== 1'b1 || out_data !== exp_word[cycle] || {out_first, out_last} !== exp_frame[cycle])
        fail(cycle, $sformatf(
             "word: expected valid 1 first/last %b data %016x, seen valid %b first/last %b%b data %016x",
             exp_frame[cycle], exp_word[cycle], out_valid, out_first, out_last, out_data));
      else passed++;
    end else if (out_valid !== 1'b0 || out_first !== 1'b0 || out_last !== 1'b0) begin
      fail(cycle, $sformatf("no word expected, seen valid %b first %b last %b data %016x", out_valid, out_first,
                            out_last, out_data));
    end

    if (exp_done.exists(cycle)) begin
      done = exp_done[cycle];
      if (stat.event_done !== 1'b1 || stat.tag !== done.tag || stat.causes !== done.causes)
        fail(cycle, $sformatf("event_done: expected tag %h causes %s, seen done %b tag %h causes %s", done.tag,
                              causes_text(done.causes), stat.event_done, stat.tag, causes_text(stat.causes)));
      else passed++;
    end else if (stat.event_done !== 1'b0) begin
      fail(cycle, $sformatf("event_done %b where none is expected", stat.event_done));
    end
  endfunction

  // Main loop
  initial begin
    string stim_path;
    string exp_path;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim=FILE");
    if (!$value$plusargs("exp=%s", exp_path)) $fatal(1, "missing +exp=FILE");
    load_stim(stim_path);
    load_exp(exp_path);
    if (exp_word.num() == 0) $fatal(1, "expected file has no output words");
    $display("tb_sorter: r%0d t%0d, %0d records, %0d expected words, %0d events", N_REGIONS, N_TRK, records.size(),
             exp_word.num(), exp_done.num());

    for (int cycle = 0; cycle <= end_cycle; cycle++) begin
      @(posedge clk);
      #1;
      rst = in_reset(cycle);
      drive_idle();
      drive_records(cycle);
      @(negedge clk);
      if (!rst) check(cycle);
      else if (exp_word.exists(cycle) || exp_done.exists(cycle)) $fatal(1, "expected output during reset");
    end

    if (next_record != records.size()) fail(end_cycle, "stimulus records left over");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sorter failed");
    $finish;
  end

endmodule
