// Unit testbench of dpf_sort_rank
`timescale 1ns / 1ps

module tb_sort_rank
  import dpf_pkg::*;
#(
    parameter int unsigned N_CAND  = 56,
    parameter int unsigned N_KEEP  = N_REGION_CANDS,
    parameter int unsigned LATENCY = 8
);

  localparam int unsigned SLOT_W = $clog2(N_CAND);
  localparam int MAX_REPORTS = 40;
  localparam int RESET_CYCLES = LATENCY + 2;
  localparam int MIN_DIRECTED = 20;

  typedef struct {
    int due;
    string name;
    dpf_cand_t [N_KEEP-1:0] cand;
    logic [N_KEEP-1:0][SLOT_W-1:0] slot;
    int kept_nobj;
    int region_trunc;
    int boundary;
  } result_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic in_valid = 1'b0;
  dpf_cand_t in_cand[N_CAND];
  logic out_valid;
  dpf_cand_t out_cand[N_KEEP];
  logic [SLOT_W-1:0] out_slot[N_KEEP];
  logic [COUNT_W-1:0] out_region_trunc;
  logic [COUNT_W-1:0] out_kept_nobj;
  logic [COUNT_W-1:0] out_boundary;

  dpf_sort_rank #(
      .N_CAND (N_CAND),
      .N_KEEP (N_KEEP),
      .LATENCY(LATENCY)
  ) u_rank (
      .clk(clk),
      .rst(rst),
      .in_valid(in_valid),
      .in_cand(in_cand),
      .out_valid(out_valid),
      .out_cand(out_cand),
      .out_slot(out_slot),
      .out_region_trunc(out_region_trunc),
      .out_kept_nobj(out_kept_nobj),
      .out_boundary(out_boundary)
  );

  always #5 clk = ~clk;

  dpf_cand_t stim[N_CAND];
  result_t pending[$];
  result_t current;
  bit holding = 1'b0;
  bit rst_sampled = 1'b1;
  string case_name = "reset";
  int cycle = 0;
  int sent = 0;
  int dropped = 0;
  int checked = 0;
  int passed = 0;
  int failed = 0;
  int watchdog_limit = 0;

  function automatic void fail(input string text);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  // Watchdog
  int clock_count = 0;
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (watchdog_limit > 0 && clock_count > watchdog_limit) begin
      $display("FAIL watchdog: no end after %0d cycles", clock_count);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_sort_rank hung");
    end
  end

  // Reference
  function automatic bit eligible(input dpf_cand_t cand);
    return cand.valid && !cand.halo && !cand.removed;
  endfunction

  // An eligible candidate's place is the number of eligible candidates ahead of it
  function automatic result_t rank_reference();
    result_t result;
    int place;
    int filled = 0;
    int count = 0;
    result.due = 0;
    result.name = case_name;
    result.cand = '0;
    result.slot = '0;
    result.kept_nobj = 0;
    result.region_trunc = 0;
    result.boundary = 0;

    for (int i = 0; i < int'(N_CAND); i++) begin
      if (stim[i].valid && stim[i].halo) result.boundary += int'(stim[i].nobj);
      if (!eligible(stim[i])) continue;
      count++;
      place = 0;
      for (int j = 0; j < int'(N_CAND); j++) begin
        if (j == i || !eligible(stim[j])) continue;
        if (stim[j].pt > stim[i].pt || (stim[j].pt == stim[i].pt && j < i)) place++;
      end
      if (place < int'(N_KEEP)) begin
        result.cand[place] = stim[i];
        result.slot[place] = SLOT_W'(i);
        result.kept_nobj += int'(stim[i].nobj);
        filled++;
      end else begin
        result.region_trunc += int'(stim[i].nobj);
      end
    end

    // Places are distinct, so the kept ones fill the front exactly
    if (filled != (count < int'(N_KEEP) ? count : int'(N_KEEP)))
      $fatal(1, "reference filled %0d places for %0d eligible", filled, count);
    for (int k = 0; k < filled; k++) if (!result.cand[k].valid) $fatal(1, "reference left place %0d empty", k);
    return result;
  endfunction

  // Stimulus
  function automatic dpf_cand_t junk_cand();
    return dpf_cand_t'($bits(dpf_cand_t)'({$urandom, $urandom}));
  endfunction

  function automatic logic [PT_W-1:0] random_pt(input int mode);
    case (mode)
      0: return PT_W'($urandom);
      1: return PT_W'($urandom_range(3));
      2: return PT_W'($urandom_range(63));
      default: begin
        case ($urandom_range(
            3
        ))
          0: return '0;
          1: return PT_W'(1);
          2: return '1 - PT_W'(1);
          default: return '1;
        endcase
      end
    endcase
  endfunction

  function automatic dpf_cand_t random_cand(input int pt_mode);
    dpf_cand_t cand = junk_cand();
    cand.ctype = dpf_ctype_e'($urandom_range(5));
    cand.pt = random_pt(pt_mode);
    return cand;
  endfunction

  function automatic dpf_cand_t make_eligible(input dpf_cand_t cand);
    dpf_cand_t result = cand;
    result.valid = 1'b1;
    result.halo = 1'b0;
    result.removed = 1'b0;
    return result;
  endfunction

  // Invalid with any flags, valid halo, or valid removed
  function automatic dpf_cand_t make_ineligible(input dpf_cand_t cand);
    dpf_cand_t result = cand;
    case ($urandom_range(
        2
    ))
      0: result.valid = 1'b0;
      1: begin
        result.valid = 1'b1;
        result.halo  = 1'b1;
      end
      default: begin
        result.valid = 1'b1;
        result.halo = 1'b0;
        result.removed = 1'b1;
      end
    endcase
    return result;
  endfunction

  function automatic void random_vector();
    int pt_mode = $urandom_range(3);
    int percent;
    case ($urandom_range(
        4
    ))
      0: percent = 5;
      1: percent = 30;
      2: percent = 60;
      3: percent = 90;
      default: percent = 100;
    endcase
    for (int i = 0; i < int'(N_CAND); i++) begin
      stim[i] = random_cand(pt_mode);
      if (int'($urandom_range(99)) < percent) stim[i] = make_eligible(stim[i]);
      else stim[i] = make_ineligible(stim[i]);
    end
  endfunction

  // Exactly `count` eligible candidates at random slots, the rest ineligible
  function automatic void eligible_count_vector(input int count, input int pt_mode);
    int order [N_CAND];
    int swap;
    int other;
    for (int i = 0; i < int'(N_CAND); i++) order[i] = i;
    for (int i = int'(N_CAND) - 1; i > 0; i--) begin
      other = $urandom_range(i);
      swap = order[i];
      order[i] = order[other];
      order[other] = swap;
    end
    for (int i = 0; i < int'(N_CAND); i++) begin
      stim[order[i]] = random_cand(pt_mode);
      if (i < count) stim[order[i]] = make_eligible(stim[order[i]]);
      else stim[order[i]] = make_ineligible(stim[order[i]]);
    end
  endfunction

  // A group of equal pT that spans places first .. first + size - 1, in shuffled slots
  function automatic void boundary_tie_vector(input int first, input int size);
    int order[N_CAND];
    int swap;
    int other;
    logic [PT_W-1:0] tie_pt = PT_W'($urandom_range(1000, 2000));
    for (int i = 0; i < int'(N_CAND); i++) order[i] = i;
    for (int i = int'(N_CAND) - 1; i > 0; i--) begin
      other = $urandom_range(i);
      swap = order[i];
      order[i] = order[other];
      order[other] = swap;
    end
    for (int i = 0; i < int'(N_CAND); i++) begin
      stim[order[i]] = make_eligible(random_cand(0));
      if (i < first) stim[order[i]].pt = tie_pt + PT_W'($urandom_range(1, 5000));
      else if (i < first + size) stim[order[i]].pt = tie_pt;
      else if (i % 3 == 0) stim[order[i]] = make_ineligible(stim[order[i]]);
      else stim[order[i]].pt = PT_W'($urandom_range(int'(tie_pt) - 1));
    end
  endfunction

  // One cycle: drive, then check at the falling edge
  task automatic tick(input bit valid, input bit reset);
    result_t expected;
    @(posedge clk);
    #1;
    rst = reset;
    in_valid = valid;
    if (valid) begin
      foreach (in_cand[i]) in_cand[i] = stim[i];
      expected = rank_reference();
      expected.due = cycle + int'(LATENCY);
      pending.push_back(expected);
      sent++;
    end else begin
      foreach (in_cand[i]) in_cand[i] = junk_cand();
    end
    @(negedge clk);
    check();
    rst_sampled = reset;
    cycle++;
  endtask

  task automatic send(input string name);
    case_name = name;
    tick(1'b1, 1'b0);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick(1'b0, 1'b0);
  endtask

  // Check
  function automatic string cand_text(input dpf_cand_t cand);
    int eta = int'(cand.eta);
    int z0 = int'(cand.z0);
    return $sformatf(
        "valid %b halo %b removed %b nobj %0d pt %0d ctype %0d eta %0d phi %0d z0 %0d",
        cand.valid,
        cand.halo,
        cand.removed,
        cand.nobj,
        cand.pt,
        cand.ctype,
        eta,
        cand.phi,
        z0
    );
  endfunction

  function automatic string difference(input result_t expected);
    for (int k = 0; k < int'(N_KEEP); k++) begin
      if (out_cand[k] !== expected.cand[k] || out_slot[k] !== expected.slot[k])
        return $sformatf(
            "place %0d: expected slot %0d %s, seen slot %0d %s",
            k,
            expected.slot[k],
            cand_text(
                expected.cand[k]
            ),
            out_slot[k],
            cand_text(
                out_cand[k]
            )
        );
    end
    if (out_kept_nobj !== COUNT_W'(expected.kept_nobj) || out_region_trunc !== COUNT_W'(expected.region_trunc) ||
        out_boundary !== COUNT_W'(expected.boundary))
      return $sformatf(
          "counts: expected kept %0d trunc %0d boundary %0d, seen kept %0d trunc %0d boundary %0d",
          expected.kept_nobj,
          expected.region_trunc,
          expected.boundary,
          out_kept_nobj,
          out_region_trunc,
          out_boundary
      );
    return "";
  endfunction

  function automatic void check();
    bit due;
    string text;
    string label;

    // A result due while reset was sampled is cleared with out_valid
    if (rst_sampled) begin
      while (pending.size() > 0 && pending[0].due <= cycle) begin
        void'(pending.pop_front());
        dropped++;
      end
      holding = 1'b0;
      if (out_valid !== 1'b0) fail($sformatf("out_valid %b in reset", out_valid));
      else passed++;
      return;
    end

    if (pending.size() > 0 && pending[0].due < cycle) $fatal(1, "result of %s missed its cycle", pending[0].name);
    due = pending.size() > 0 && pending[0].due == cycle;
    if (due) begin
      current = pending.pop_front();
      holding = 1'b1;
      checked++;
    end
    if (out_valid !== due) fail($sformatf("out_valid: expected %b, seen %b", due, out_valid));
    else passed++;
    if (holding) begin
      text  = difference(current);
      label = due ? current.name : {current.name, " (held)"};
      if (text != "") fail($sformatf("%s: %s", label, text));
      else passed++;
    end
  endfunction

  // Main sequence
  initial begin
    int seed;
    int vectors;
    int directed;
    seed = 1;
    vectors = 2000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("vectors=%d", vectors));
    void'($urandom(seed));
    watchdog_limit = 8 * vectors + 4000;
    foreach (in_cand[i]) in_cand[i] = '0;
    $display("tb_sort_rank: N_CAND %0d N_KEEP %0d LATENCY %0d seed %0d vectors %0d", N_CAND, N_KEEP, LATENCY, seed,
             vectors);

    repeat (RESET_CYCLES) tick(1'b0, 1'b1);
    idle(3);

    // No eligible candidate
    foreach (stim[i]) stim[i] = make_ineligible(random_cand(0));
    send("no eligible");
    foreach (stim[i]) begin
      stim[i] = junk_cand();
      stim[i].valid = 1'b0;
    end
    send("all invalid");
    foreach (stim[i]) begin
      stim[i] = make_eligible(random_cand(0));
      stim[i].removed = 1'b1;
    end
    send("all removed");
    idle(2);

    // All eligible
    eligible_count_vector(N_CAND, 0);
    send("all eligible");
    eligible_count_vector(N_CAND, 1);
    send("all eligible, dense pT");
    eligible_count_vector(N_KEEP, 0);
    send("N_KEEP eligible");
    eligible_count_vector(N_KEEP + 1, 0);
    send("N_KEEP + 1 eligible");
    eligible_count_vector(N_KEEP - 1, 2);
    send("N_KEEP - 1 eligible");
    eligible_count_vector(1, 0);
    send("one eligible");
    idle(LATENCY + 1);

    // All equal pT
    foreach (stim[i]) begin
      stim[i] = make_eligible(random_cand(0));
      stim[i].pt = PT_W'(777);
    end
    send("all equal pT");
    foreach (stim[i]) stim[i].pt = '0;
    send("all pT 0");
    foreach (stim[i]) stim[i].pt = '1;
    send("all pT max");
    foreach (stim[i]) if ($urandom_range(1) == 0) stim[i] = make_ineligible(stim[i]);
    send("equal pT, some ineligible");
    idle(2);

    // Only halo
    foreach (stim[i]) begin
      stim[i] = random_cand(0);
      stim[i].valid = 1'b1;
      stim[i].halo = 1'b1;
    end
    send("only halo");
    foreach (stim[i]) begin
      stim[i].removed = 1'b1;
      stim[i].nobj = 2'd3;
    end
    send("only halo, all removed");
    idle(1);

    // pT tie across the keep boundary
    boundary_tie_vector(N_KEEP - 2, 5);
    send("tie across N_KEEP");
    boundary_tie_vector(N_KEEP - 1, 2);
    send("tie of two across N_KEEP");
    boundary_tie_vector(0, N_CAND);
    send("tie of all across N_KEEP");
    boundary_tie_vector(N_KEEP - 3, N_CAND - N_KEEP + 3);
    send("tie to the end across N_KEEP");
    idle(3);

    // Back to back
    for (int i = 0; i < 3 * int'(LATENCY); i++) begin
      random_vector();
      send($sformatf("back to back %0d", i));
    end
    idle(LATENCY + 2);

    // Reset with results in flight
    random_vector();
    send("before reset 0");
    random_vector();
    send("before reset 1");
    idle(1);
    repeat (LATENCY) tick(1'b0, 1'b1);
    random_vector();
    send("after reset");
    idle(LATENCY + 2);
    if (dropped != 2) fail($sformatf("reset test: %0d results dropped instead of 2", dropped));
    directed = sent - dropped;
    if (directed < MIN_DIRECTED) $fatal(1, "only %0d directed results", directed);

    // Random, with gaps
    for (int i = 0; i < vectors; i++) begin
      random_vector();
      send($sformatf("random %0d", i));
      if ($urandom_range(1) == 0) idle($urandom_range(1, 3));
    end
    idle(LATENCY + 4);

    if (pending.size() != 0) fail($sformatf("%0d results never checked", pending.size()));
    if (checked != sent - dropped || checked < directed + vectors)
      fail($sformatf("%0d results checked, %0d expected", checked, directed + vectors));
    $display("%0d results checked (%0d directed, %0d random), %0d cycles", checked, directed, vectors, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sort_rank failed");
    $finish;
  end

endmodule
