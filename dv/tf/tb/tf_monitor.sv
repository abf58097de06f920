// Output link framing and status port monitor
module tf_monitor
  import tf_tb_pkg::*;
(
    input logic clk,
    input int cycle,
    input logic rst_core,

    input logic [N_OUT-1:0] out_valid,
    input logic [N_OUT-1:0] out_eoe,
    input logic [N_OUT-1:0][63:0] out_data,
    input logic status_valid,
    input logic [STATUS_W-1:0] status,
    input logic irq
);

  int errors = 0;
  int frames = 0;
  int cut = 0;

  // Open frame per link: words still due, -1 when closed
  int remaining[N_OUT];
  int header_cycle[N_OUT];
  logic [7:0] header_count[N_OUT];
  bit core_was_reset = 1'b0;

  status_t seen;

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: monitor: %s", cycle, text);
  endfunction

  // Header fields that the status must repeat
  function automatic void check_header(input int link, input logic [63:0] word);
    if (word[63:60] != 4'h1) report($sformatf("link %0d: header type %0d, expected 1", link, word[63:60]));
    if (word[31:21] != 11'd0) report($sformatf("link %0d: header bits 31:21 are %03h", link, word[31:21]));
    if (int'(word[7:0]) > MAX_TRACKS) report($sformatf("link %0d: header count %0d", link, word[7:0]));
    if (status_valid !== 1'b1) begin
      report($sformatf("link %0d: header without status_valid", link));
      return;
    end
    seen = status_t'(status);
    if (word[7:0] != 8'(seen.tracks[link]))
      report($sformatf("link %0d: header count %0d, status tracks %0d", link, word[7:0], seen.tracks[link]));
    if (word[15:8] != seen.epoch || word[16] != !seen.id_learned || word[43:32] != seen.bx ||
        word[59:44] != seen.event_id || word[20] != seen.timing_err)
      report($sformatf("link %0d: header %016h disagrees with the status tag", link, word));
    for (int flag = 0; flag < 3; flag++) begin
      bit any = 1'b0;
      for (int l = 0; l < N_LINKS; l++) any |= seen.link_flags[3*l+flag];
      if (word[17+flag] != any) report($sformatf("link %0d: header flag bit %0d is %b, status gives %b", link,
                                                 17 + flag, word[17+flag], any));
    end
  endfunction

  // Counts and balance per lane
  function automatic void check_status();
    int truncated;
    seen = status_t'(status);
    if (out_valid !== 2'b11) report($sformatf("status_valid with out_valid %b", out_valid));
    for (int k = 0; k < N_OUT; k++) begin
      truncated = int'(seen.candidates[k]) > MAX_TRACKS ? int'(seen.candidates[k]) - MAX_TRACKS : 0;
      if (int'(seen.truncated[k]) != truncated)
        report($sformatf("lane %0d: %0d truncated for %0d candidates", k, seen.truncated[k], seen.candidates[k]));
      if (int'(seen.candidates[k]) != int'(seen.truncated[k]) + int'(seen.rejected[k]) +
          int'(seen.duplicates[k]) + int'(seen.tracks[k]))
        report($sformatf("lane %0d: balance, %0d candidates != %0d truncated + %0d rejected + %0d duplicates + %0d tracks",
                         k, seen.candidates[k], seen.truncated[k], seen.rejected[k], seen.duplicates[k],
                         seen.tracks[k]));
    end
  endfunction

  function automatic void sample();
    if (!core_was_reset) return;
    if ($isunknown({out_valid, out_eoe, status_valid, irq}))
      report($sformatf("unknown control output: out_valid %b out_eoe %b status_valid %b irq %b", out_valid, out_eoe,
                       status_valid, irq));
    if (status_valid === 1'b1) begin
      if ($isunknown(status)) report("unknown status");
      else check_status();
    end

    for (int k = 0; k < N_OUT; k++) begin
      // A core reset ends an open frame without output
      if (remaining[k] >= 0 && rst_core === 1'b1) begin
        remaining[k] = -1;
        cut++;
      end
      if (out_valid[k] !== 1'b1) begin
        if (remaining[k] >= 0) begin
          report($sformatf("link %0d: out_valid low with %0d words of the frame from cycle %0d still due", k,
                           remaining[k], header_cycle[k]));
          remaining[k] = -1;
        end
        continue;
      end
      if ($isunknown(out_data[k])) report($sformatf("link %0d: unknown out_data", k));
      if (remaining[k] < 0) begin
        check_header(k, out_data[k]);
        header_cycle[k] = cycle;
        header_count[k] = out_data[k][7:0];
        remaining[k] = int'(out_data[k][7:0]);
      end else begin
        if (out_data[k][63:57] != 7'd0) report($sformatf("link %0d: track word %016h, bits 63:57 set", k, out_data[k]));
        remaining[k]--;
      end
      if (out_eoe[k] !== (remaining[k] == 0))
        report($sformatf("link %0d: out_eoe %b with %0d words of the frame from cycle %0d still due", k, out_eoe[k],
                         remaining[k], header_cycle[k]));
      if (remaining[k] == 0) begin
        remaining[k] = -1;
        frames++;
      end
    end

    if (status_valid === 1'b1) begin
      for (int k = 0; k < N_OUT; k++)
        if (header_cycle[k] != cycle) report($sformatf("status_valid without a header on link %0d", k));
    end
  endfunction

  always @(posedge clk) begin
    sample();
    if (rst_core === 1'b1) core_was_reset <= 1'b1;
  end

  initial begin
    for (int k = 0; k < N_OUT; k++) begin
      remaining[k] = -1;
      header_cycle[k] = -1;
    end
  end

endmodule
