// Output framing, word layout and event status consistency
module calo_monitor
  import calo_tb_pkg::*;
#(
    parameter int N_ETA = 32,
    parameter int N_CORE = 8,
    parameter int N_JETS = 12
) (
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

  // Seeds of one kind are 3 (clusters) or 5 (jets) towers apart, so at most one per block of that size
  localparam int GRID_TOWERS = N_ETA * (N_CORE + HALO_COLUMNS);
  localparam int MAX_CLUSTERS = ((N_ETA + 2) / 3) * ((N_CORE + 2) / 3);
  localparam int MAX_JETS = ((N_ETA + 4) / 5) * ((N_CORE + 4) / 5);

  int errors = 0;
  bit core_was_reset;

  // Order within the open frame of each link
  int last_row[N_OUT];
  int last_pt;

  status_t seen;

  dpf_frame_monitor #(.N_OUT(N_OUT)) u_frames ();

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: monitor: %s", cycle, text);
    if (errors == 50) $display("monitor: later errors are counted but not printed");
  endfunction

  function automatic int signed_eta(input logic [9:0] eta);
    return int'(signed'(eta));
  endfunction

  // Header fields that the status must repeat
  function automatic void check_header(input int link, input logic [63:0] word);
    int limit;
    limit = link == LINK_JETS ? N_JETS + SUMS_WORDS : MAX_CLUSTERS;
    if (word[63:60] != OUT_TYPE[link])
      report($sformatf("link %0d: header type %0d, expected %0d", link, word[63:60], OUT_TYPE[link]));
    if (word[31:21] != 11'd0) report($sformatf("link %0d: header bits 31:21 are %03h", link, word[31:21]));
    if (int'(word[7:0]) > limit) report($sformatf("link %0d: header count %0d, at most %0d", link, word[7:0], limit));
    if (link == LINK_JETS && int'(word[7:0]) < SUMS_WORDS)
      report($sformatf("link %0d: header count %0d leaves no room for the sums", link, word[7:0]));
    last_row[link] = -1;
    if (link == LINK_JETS) last_pt = 1 << 16;

    if (status_valid !== 1'b1) begin
      report($sformatf("link %0d: header without status_valid", link));
      return;
    end
    seen = status_t'(status);
    if (int'(word[7:0]) != header_count(seen, link))
      report($sformatf("link %0d: header count %0d, the status gives %0d", link, word[7:0], header_count(seen, link)));
    if (word[15:8] != seen.epoch || word[16] != !seen.id_learned || word[43:32] != seen.bx ||
        word[59:44] != seen.event_id || word[20] != seen.timing_err)
      report($sformatf("link %0d: header %016h disagrees with the status tag", link, word));
    for (int flag = 0; flag < 3; flag++) begin
      bit any = 1'b0;
      for (int l = 0; l < N_LINKS; l++) any |= seen.link_flags[3*l+flag];
      if (word[17+flag] != any)
        report($sformatf("link %0d: header flag bit %0d is %b, the status gives %b", link, 17 + flag, word[17+flag],
                         any));
    end
  endfunction

  // Clusters leave in raster order of their seeds, and the row comes back from eta because the shift is below 8
  function automatic void check_cluster(input int link, input logic [63:0] word);
    int eta;
    int row;
    eta = signed_eta(word[25:16]);
    row = (eta >>> 4) + N_ETA / 2;
    if (word[63:50] != 14'd0 || word[45:36] != 10'd0 || word[49] != 1'b0)
      report($sformatf("link %0d: cluster word %016h has reserved bits set", link, word));
    if (link == LINK_EM ? word[46] != 1'b1 : word[47:46] != 2'b00)
      report($sformatf("link %0d: cluster word %016h, quality %h", link, word, word[49:46]));
    if (word[48] != (word[15:0] == 16'hFFFF))
      report($sformatf("link %0d: cluster word %016h, saturation bit and pT disagree", link, word));
    if (!((eta & 15) inside {4, 8, 12}) || !(int'(word[29:26]) inside {4, 8, 12}) || row < 0 || row >= N_ETA)
      report($sformatf("link %0d: cluster word %016h is not at a tower centre or quarter", link, word));
    if (row < last_row[link])
      report($sformatf("link %0d: cluster of row %0d after one of row %0d", link, row, last_row[link]));
    last_row[link] = row;
  endfunction

  function automatic void check_jet(input logic [63:0] word);
    int eta;
    int row;
    eta = signed_eta(word[25:16]);
    row = (eta >>> 4) + N_ETA / 2;
    if (word[63:50] != 14'd0 || word[45:36] != 10'd0 || word[49] != 1'b0 || word[47] != 1'b0)
      report($sformatf("link 2: jet word %016h has reserved bits set", word));
    if ((eta & 15) != 8 || word[29:26] != 4'd8 || row < 0 || row >= N_ETA)
      report($sformatf("link 2: jet word %016h is not at a tower centre", word));
    else if (word[46] != (row < 7 || row > N_ETA - 8))
      report($sformatf("link 2: jet word %016h of row %0d, edge bit %b", word, row, word[46]));
    if (word[48] && word[15:0] != 16'hFFFF) report($sformatf("link 2: saturated jet word %016h", word));
    if (int'(word[15:0]) > last_pt)
      report($sformatf("link 2: jet pT %0d after a jet of pT %0d", word[15:0], last_pt));
    last_pt = int'(word[15:0]);
  endfunction

  function automatic void check_word(input int link, input int index, input logic [63:0] word);
    if (link != LINK_JETS) check_cluster(link, word);
    else if (index < u_frames.header_count[link] - SUMS_WORDS) check_jet(word);
    else if (word[63:60] != 4'd0) report($sformatf("link 2: sums word %016h, bits 63:60 set", word));
  endfunction

  // Counts and balance
  function automatic void check_status();
    seen = status_t'(status);
    if (int'(seen.jets_found) != int'(seen.jets_below) + int'(seen.jets_sent) + int'(seen.jets_truncated))
      report($sformatf("jet balance, %0d found != %0d below + %0d sent + %0d truncated", seen.jets_found,
                       seen.jets_below, seen.jets_sent, seen.jets_truncated));
    if (int'(seen.jets_sent) > N_JETS || (seen.jets_truncated != 0 && int'(seen.jets_sent) != N_JETS))
      report($sformatf("%0d jets sent and %0d truncated with N_JETS %0d", seen.jets_sent, seen.jets_truncated,
                       N_JETS));
    if (int'(seen.jets_found) > MAX_JETS) report($sformatf("%0d jet seeds, at most %0d", seen.jets_found, MAX_JETS));
    if (int'(seen.em_sent) + int'(seen.em_failed) > MAX_CLUSTERS || int'(seen.had_sent) > MAX_CLUSTERS)
      report($sformatf("%0d EM sent, %0d failed, %0d hadronic sent, at most %0d seeds of a kind", seen.em_sent,
                       seen.em_failed, seen.had_sent, MAX_CLUSTERS));
    if (int'(seen.masked) + int'(seen.saturated) > GRID_TOWERS)
      report($sformatf("%0d masked and %0d saturated of %0d grid towers", seen.masked, seen.saturated, GRID_TOWERS));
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

    u_frames.sample(cycle, rst_core, out_valid, out_eoe, out_data);
    for (int k = 0; k < N_OUT; k++) begin
      if (u_frames.position[k] == 0) check_header(k, out_data[k]);
      else if (u_frames.position[k] > 0) check_word(k, u_frames.position[k] - 1, out_data[k]);
    end

    if (status_valid === 1'b1) begin
      for (int k = 0; k < N_OUT; k++)
        if (u_frames.position[k] != 0) report($sformatf("status_valid without a header on link %0d", k));
    end
  endfunction

  always @(posedge clk) begin
    sample();
    if (rst_core === 1'b1) core_was_reset <= 1'b1;
  end

  function automatic int total_errors();
    return errors + u_frames.errors;
  endfunction

  initial core_was_reset = 1'b0;

endmodule
