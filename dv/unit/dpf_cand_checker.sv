// Expected dpf_cand_if records of the linker and pile-up unit testbenches, checked in their output cycle
module dpf_cand_checker
  import dpf_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter int unsigned N_CAND = 56,
    parameter int unsigned LATENCY = 48,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned MAX_REPORTS = 4,
    // The pile-up bench leaves the pT of a removed candidate unchecked, because the sorter drops it and the
    // specification does not fix it.
    parameter bit CHECK_REMOVED_PT = 1'b1
) (
    input logic clk,
    input int cycle,
    input bit checking,
    dpf_cand_if.sink cands
);

  // Expected records in flight, one ring per lane
  int exp_due[LANES][DEPTH];
  int exp_number[LANES][DEPTH];
  string exp_name[LANES][DEPTH];
  string exp_stimulus[LANES][DEPTH];
  logic [REGION_W-1:0] exp_region[LANES][DEPTH];
  logic exp_last[LANES][DEPTH];
  dpf_tag_t exp_tag[LANES][DEPTH];
  logic [COUNT_W-1:0] exp_trunc[LANES][DEPTH];
  logic [COUNT_W-1:0] exp_pileup[LANES][DEPTH];
  dpf_cand_t exp_cand[LANES][DEPTH][N_CAND];
  int wr_ptr[LANES];
  int rd_ptr[LANES];

  int passed = 0;
  int failed = 0;
  int reports = 0;
  int records = 0;

  initial begin
    for (int lane = 0; lane < LANES; lane++) begin
      wr_ptr[lane] = 0;
      rd_ptr[lane] = 0;
    end
  end

  function automatic string cand_text(dpf_cand_t c);
    int eta = int'($signed(c.eta));
    int z0 = int'($signed(c.z0));
    return $sformatf("v%0d t%0d halo%0d rm%0d n%0d pt %0d eta %0d phi %0d z0 %0d", c.valid, c.ctype, c.halo,
                     c.removed, c.nobj, c.pt, eta, c.phi, z0);
  endfunction

  // Candidates match on every field of a valid slot, and on valid alone otherwise
  function automatic bit cand_match(dpf_cand_t expected, dpf_cand_t seen);
    if (expected.valid !== 1'b1) return seen.valid === 1'b0;
    if (!CHECK_REMOVED_PT && expected.removed === 1'b1) begin
      seen.pt = expected.pt;
    end
    return seen === expected;
  endfunction

  // Next record of the expected file, due LATENCY cycles after its input. Returns an error text, empty when none.
  function automatic string expect_record(int fd, int lane, string name, string stimulus);
    int slot_index;
    int exp_lane;
    int exp_last_value;
    if (lane >= LANES) return "lane out of range";
    if (wr_ptr[lane] - rd_ptr[lane] >= DEPTH) return "more records in flight than the ring holds";
    slot_index = wr_ptr[lane] % DEPTH;
    if ($fscanf(fd, " X %d %h %d %h %h %h", exp_lane, exp_region[lane][slot_index], exp_last_value,
                exp_tag[lane][slot_index], exp_trunc[lane][slot_index], exp_pileup[lane][slot_index]) != 6 ||
        exp_lane != lane) begin
      return "expected file out of step with the stimulus";
    end
    exp_last[lane][slot_index] = exp_last_value[0];
    for (int s = 0; s < N_CAND; s++) begin
      dpf_cand_t c;
      if ($fscanf(fd, " %h", c) != 1) return "short expected slot list";
      exp_cand[lane][slot_index][s] = c;
    end
    exp_due[lane][slot_index] = cycle + LATENCY;
    exp_number[lane][slot_index] = records;
    exp_name[lane][slot_index] = name;
    exp_stimulus[lane][slot_index] = stimulus;
    records++;
    wr_ptr[lane]++;
    return "";
  endfunction

  function automatic bit idle();
    for (int lane = 0; lane < LANES; lane++) begin
      if (rd_ptr[lane] != wr_ptr[lane]) return 0;
    end
    return 1;
  endfunction

  // Final count, true when every record arrived and matched
  function automatic bit summary();
    $display("%0d passed, %0d failed", passed, failed);
    return failed == 0 && passed == records;
  endfunction

  task automatic report(int lane, int slot_index, string what);
    if (reports < MAX_REPORTS) begin
      $display("FAIL cycle %0d lane %0d record %0d case %s: %s", cycle, lane, exp_number[lane][slot_index],
               exp_name[lane][slot_index], what);
    end
  endtask

  task automatic report_stimulus(int lane, int slot_index);
    if (reports < MAX_REPORTS) $write("%s", exp_stimulus[lane][slot_index]);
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

endmodule
