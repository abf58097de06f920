// Test plan cover points of the track finder
module tf_cover
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst_core,
    input logic rst_apb,
    input logic status_valid,
    // Only the counts are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dpf_tf_status_t status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0][3:0] inflight,
    input logic active_bank,
    input logic commit_start,
    input logic commit_rejected,
    input logic [STORE_BUFFERS-1:0] front_slots
);

  logic busy;
  logic commit_busy;

  // Events in flight in either bank, or still in the front
  assign busy = inflight != '0 || front_slots != '0;

  // Commit accepted while events of the active bank were in flight
  always_ff @(posedge clk) begin
    if (rst_core || rst_apb || commit_rejected) begin
      commit_busy <= 1'b0;
    end else if (commit_start && inflight[active_bank] != '0) begin
      commit_busy <= 1'b1;
    end
  end

  // Counts of the event status
  c_cell_overflow :
  cover property (@(posedge clk) !rst_core && status_valid && status.overflow != '0);
  c_truncated_lane0 :
  cover property (@(posedge clk) !rst_core && status_valid && status.truncated[0] != '0);
  c_truncated_lane1 :
  cover property (@(posedge clk) !rst_core && status_valid && status.truncated[1] != '0);
  c_duplicate_removed :
  cover property (@(posedge clk) !rst_core && status_valid && status.duplicates != '0);

  // Commits and resets
  c_bad_crc_in_flight :
  cover property (@(posedge clk) !rst_core && commit_rejected && commit_busy);
  c_core_reset_in_traffic :
  cover property (@(posedge clk) rst_core && !rst_apb && busy);
  c_apb_reset_in_traffic :
  cover property (@(posedge clk) rst_apb && !rst_core && busy);

endmodule

// Link error kinds of one stub link
module tf_cover_link
  import dpf_base_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic valid,
    input logic eoe,
    input logic [1:0] frame,
    input logic [5:0] index,
    input logic examine,
    input logic header_shaped,
    input logic in_window,
    input logic header_seen,
    input logic bx_match,
    input logic id_match,
    input logic learned,
    input logic drop,
    input logic [1:0][2:0] flag_set
);

  localparam logic [1:0] ACCEPTED = 2'd1;

  logic full_frame;

  // Previous word was object 64 of an accepted frame with no end of event
  always_ff @(posedge clk) begin
    if (rst) begin
      full_frame <= 1'b0;
    end else if (valid) begin
      full_frame <= frame == ACCEPTED && index == 6'(MAX_LINK_OBJ - 1) && !eoe;
    end
  end

  c_link_short :
  cover property (@(posedge clk) !rst && (flag_set[0][FLAG_SHORT] || flag_set[1][FLAG_SHORT]));
  c_link_long :
  cover property (@(posedge clk) !rst && (flag_set[0][FLAG_LONG] || flag_set[1][FLAG_LONG]));
  c_link_misaligned :
  cover property (@(posedge clk) !rst && (flag_set[0][FLAG_MISALIGNED] || flag_set[1][FLAG_MISALIGNED]));
  c_link_stray :
  cover property (@(posedge clk) !rst && examine && !header_shaped);
  c_link_wrong_bx :
  cover property (@(posedge clk) !rst && examine && header_shaped && in_window && !header_seen && !bx_match);
  c_link_wrong_id :
  cover property (@(posedge clk) !rst && examine && header_shaped && in_window && !header_seen && bx_match &&
                  learned && !id_match);
  c_stub_past_limit :
  cover property (@(posedge clk) !rst && full_frame && examine && drop);

endmodule

// Rows of one layer's stub at the edges of the array
module tf_cover_stub
  import dpf_tf_pkg::*;
#(
    parameter  int unsigned N_QPT   = 16,
    parameter  int unsigned N_PHI   = 32,
    localparam int unsigned CLAMP_W = $clog2(N_PHI) + 2
) (
    input logic clk,
    input logic rst,
    input logic valid,
    input dpf_tf_window_t window,
    input logic signed [CLAMP_W-1:0] edge_row[N_QPT+1]
);

  localparam logic signed [CLAMP_W-1:0] LAST_ROW = CLAMP_W'(N_PHI - 1);

  logic [N_QPT-1:0] bottom;
  logic [N_QPT-1:0] top;
  logic [N_QPT-1:0] outside;

  // Column rows as the fill sees them, for the columns that take the stub
  always_comb begin
    for (int c = 0; c < N_QPT; c++) begin
      logic signed [CLAMP_W-1:0] low;
      logic differ;
      logic taken;
      low = edge_row[c] < edge_row[c+1] ? edge_row[c] : edge_row[c+1];
      differ = edge_row[c] != edge_row[c+1];
      taken = valid && c >= int'(window.first) && c <= int'(window.last);
      bottom[c] = taken && differ && low == -1;
      top[c] = taken && differ && low == LAST_ROW;
      outside[c] = taken && (low < -1 || low > LAST_ROW || (low == -1 && !differ));
    end
  end

  c_rows_cut_at_bottom :
  cover property (@(posedge clk) !rst && bottom != '0);
  c_rows_cut_at_top :
  cover property (@(posedge clk) !rst && top != '0);
  c_stub_off_array :
  cover property (@(posedge clk) !rst && outside != '0);

endmodule

// Fits of one lane
module tf_cover_fit
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16
) (
    input logic clk,
    input logic rst,
    input logic cand_valid,
    input logic [CAND_COLUMN_W-1:0] cand_column,
    input logic tie_valid,
    input logic [N_LAYERS-1:0][HIT_W-1:0] tie_hits,
    input logic [FIT_W:0] magnitude[N_LAYERS][IDS_PER_CELL],
    input logic signed [FIT_W-1:0] residual[N_LAYERS][IDS_PER_CELL],
    input logic solve_valid,
    input logic [N_LAYERS-1:0] solve_pattern,
    input logic z0_valid,
    input logic [FIT_W:0] z0_magnitude,
    input logic [15:0] z0_max,
    input logic chi2_valid,
    input logic [CHI2_W-1:0] chi2,
    input logic [CHI2_W-1:0] chi2_cut
);

  localparam int unsigned HALF = N_QPT / 2;

  logic tie;
  logic [2:0] layers;

  // Two stubs of a layer at equal |rr| on either side of the centre line
  always_comb begin
    tie = 1'b0;
    for (int l = 0; l < N_LAYERS; l++) begin
      tie |= tie_hits[l] >= HIT_W'(2) && magnitude[l][0] == magnitude[l][1] && residual[l][0] != residual[l][1];
    end
  end

  assign layers = 3'($countones(solve_pattern));

  // Candidate columns
  c_column_first :
  cover property (@(posedge clk) !rst && cand_valid && cand_column == '0);
  c_column_below_zero :
  cover property (@(posedge clk) !rst && cand_valid && cand_column == CAND_COLUMN_W'(HALF - 1));
  c_column_above_zero :
  cover property (@(posedge clk) !rst && cand_valid && cand_column == CAND_COLUMN_W'(HALF));
  c_column_last :
  cover property (@(posedge clk) !rst && cand_valid && cand_column == CAND_COLUMN_W'(N_QPT - 1));

  // Fits
  c_fit_four_layers :
  cover property (@(posedge clk) !rst && solve_valid && layers == 3'd4);
  c_fit_five_layers :
  cover property (@(posedge clk) !rst && solve_valid && layers == 3'd5);
  c_fit_six_layers :
  cover property (@(posedge clk) !rst && solve_valid && layers == 3'd6);
  c_residual_tie :
  cover property (@(posedge clk) !rst && tie_valid && tie);
  c_chi2_at_cut :
  cover property (@(posedge clk) !rst && chi2_valid && chi2 == chi2_cut);
  c_z0_at_cut :
  cover property (@(posedge clk) !rst && z0_valid && z0_magnitude == {1'b0, z0_max});

endmodule

bind dpf_tf_top tf_cover u_cover (
    .clk(clk),
    .rst_core(rst_core),
    .rst_apb(rst_apb),
    .status_valid(status_valid),
    .status(status),
    .inflight(u_config.u_engine.inflight),
    .active_bank(active_bank),
    .commit_start(u_config.commit_start),
    .commit_rejected(u_config.commit_rejected),
    .front_slots(u_front.slot_active_q)
);

bind dpf_link_rx tf_cover_link u_cover (
    .clk(clk),
    .rst(rst),
    .valid(valid),
    .eoe(eoe),
    .frame(frame_q),
    .index(index_q),
    .examine(examine),
    .header_shaped(header_shaped),
    .in_window(in_window),
    .header_seen(header_seen_q),
    .bx_match(bx_match),
    .id_match(id_match),
    .learned(learned),
    .drop(drop),
    .flag_set(flag_set)
);

bind dpf_tf_hough_stub tf_cover_stub #(
    .N_QPT(N_QPT),
    .N_PHI(N_PHI)
) u_cover (
    .clk(clk),
    .rst(rst),
    .valid(valid_3),
    .window(window_3),
    .edge_row(edge_row_3)
);

// The residual, solve and chi-squared stages start at fit cycles 1, 11 and 18, so the stage registers read here
// line up with the valid bit delayed by 10, 11, 19 and 27 cycles.
bind dpf_tf_fit_lane tf_cover_fit #(
    .N_QPT(N_QPT)
) u_cover (
    .clk(clk),
    .rst(rst),
    .cand_valid(cand.valid),
    .cand_column(cand.column),
    .tie_valid(valid_q[10]),
    .tie_hits(u_residual.hits_q[9]),
    .magnitude(u_residual.mag_stub),
    .residual(u_residual.rr_stub),
    .solve_valid(valid_q[11]),
    .solve_pattern(solve_pattern),
    .z0_valid(valid_q[19]),
    .z0_magnitude(u_chi2.z0_mag_q),
    .z0_max(u_chi2.cfg_bank[u_chi2.bank_q[1]].z0_max),
    .chi2_valid(valid_q[27]),
    .chi2(u_chi2.chi2_q),
    .chi2_cut(u_chi2.cfg_bank[u_chi2.bank_q[9]].chi2_cut)
);
