// Fitter and formatter of one readout lane, one candidate a cycle and FIT_LAT cycles from candidate to result.
// The stub fetch leaves in the candidate's cycle 0, and the stubs meet the registered candidate at cycle 1.
// Residuals and stub selection take cycles 1 to 11, the weighted sums and the fitted point 11 to 18, and
// chi-squared with the cuts and the duplicate test 18 to 28, while the formatter has the word at cycle 29.
// A delay line pads the result to FIT_LAT, and the candidate context travels alongside in a delay line of its own.
module dpf_tf_fit_lane
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,
    input logic rst,
    dpf_tf_cand_if.sink cand,
    dpf_tf_fetch_if.requester fetch,
    dpf_tf_cfg_if.sink cfg,
    dpf_tf_track_if.source track
);

  localparam int unsigned RESIDUAL_LAT = 10;
  localparam int unsigned SOLVE_LAT = 7;
  localparam int unsigned CHI2_LAT = 10;
  localparam int unsigned RESIDUAL_START = 1;
  localparam int unsigned SOLVE_START = RESIDUAL_START + RESIDUAL_LAT;
  localparam int unsigned CHI2_START = SOLVE_START + SOLVE_LAT;
  localparam int unsigned OUTCOME_READY = CHI2_START + CHI2_LAT;
  localparam int unsigned WORD_READY = OUTCOME_READY + 1;

  if (WORD_READY > FIT_LAT) begin : gen_latency_check
    $error("dpf_tf_fit_lane: the pipeline needs %0d cycles, more than FIT_LAT", WORD_READY);
  end

  typedef struct packed {
    logic bank;
    logic [CAND_COLUMN_W-1:0] column;
    logic [CAND_ROW_W-1:0] row;
    logic [N_LAYERS-1:0][HIT_W-1:0] hits;
  } context_t;

  // Result with its outcome
  typedef struct packed {
    logic kept;
    logic rejected;
    logic duplicate;
    logic [63:0] word;
  } result_t;

  context_t context_q[RESIDUAL_START:CHI2_START];
  logic [FIT_LAT:1] valid_q;
  logic [FIT_LAT:1] start_q;
  logic [N_LAYERS-1:0] solve_pattern;
  logic [N_LAYERS-1:0] chi2_pattern;

  logic signed [FIT_W-1:0] rr[N_LAYERS];
  logic signed [FIT_W-1:0] g[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z[N_LAYERS];
  logic [STUB_R_W-1:0] r[N_LAYERS];
  logic signed [FIT_W-1:0] rr_q[SOLVE_START+1:CHI2_START][N_LAYERS];
  logic signed [FIT_W-1:0] g_q[SOLVE_START+1:CHI2_START][N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_q[SOLVE_START+1:CHI2_START][N_LAYERS];
  logic [STUB_R_W-1:0] r_q[SOLVE_START+1:CHI2_START][N_LAYERS];

  logic signed [FIT_W-1:0] dx;
  logic signed [FIT_W-1:0] dphi;
  logic signed [FIT_W-1:0] z0;
  logic signed [FIT_W-1:0] t;
  logic signed [X_FIT_W-1:0] x_fit;
  logic signed [PHI_FIT_W-1:0] phi_fit;

  logic kept;
  logic rejected;
  logic duplicate;
  logic [1:0] qc;
  logic [63:0] word;
  logic kept_q;
  logic rejected_q;
  logic duplicate_q;
  result_t result;
  result_t result_q[WORD_READY+1:FIT_LAT];

  // Stub fetch
  assign fetch.buffer = cand.store_buffer;
  always_comb begin
    for (int l = 0; l < N_LAYERS; l++) begin
      fetch.id[l] = cand.cells[l].ids;
    end
  end

  // Strobes
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
      start_q <= '0;
    end else begin
      valid_q <= {valid_q[FIT_LAT-1:1], cand.valid};
      start_q <= {start_q[FIT_LAT-1:1], cand.start};
    end
  end

  // Candidate context
  always_ff @(posedge clk) begin
    context_q[RESIDUAL_START].bank <= cand.bank;
    context_q[RESIDUAL_START].column <= cand.column;
    context_q[RESIDUAL_START].row <= cand.row;
    for (int l = 0; l < N_LAYERS; l++) begin
      context_q[RESIDUAL_START].hits[l] <= cand.cells[l].hits;
    end
    for (int k = RESIDUAL_START + 1; k <= CHI2_START; k++) begin
      context_q[k] <= context_q[k-1];
    end
  end

  always_comb begin
    for (int l = 0; l < N_LAYERS; l++) begin
      solve_pattern[l] = context_q[SOLVE_START].hits[l] != '0;
      chi2_pattern[l]  = context_q[CHI2_START].hits[l] != '0;
    end
  end

  // Residuals and stub selection
  dpf_tf_fit_residual #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_residual (
      .clk(clk),
      .cfg_bank(cfg.bank),
      .bank(context_q[RESIDUAL_START].bank),
      .column(context_q[RESIDUAL_START].column),
      .row(context_q[RESIDUAL_START].row),
      .hits(context_q[RESIDUAL_START].hits),
      .stub(fetch.stub),
      .rr(rr),
      .g(g),
      .z(z),
      .r(r)
  );

  // Selected stubs wait for the fit
  always_ff @(posedge clk) begin
    rr_q[SOLVE_START+1] <= rr;
    g_q[SOLVE_START+1]  <= g;
    z_q[SOLVE_START+1]  <= z;
    r_q[SOLVE_START+1]  <= r;
    for (int k = SOLVE_START + 2; k <= CHI2_START; k++) begin
      rr_q[k] <= rr_q[k-1];
      g_q[k]  <= g_q[k-1];
      z_q[k]  <= z_q[k-1];
      r_q[k]  <= r_q[k-1];
    end
  end

  // Weighted sums
  dpf_tf_fit_solve #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_solve (
      .clk(clk),
      .cfg_bank(cfg.bank),
      .bank(context_q[SOLVE_START].bank),
      .column(context_q[SOLVE_START].column),
      .row(context_q[SOLVE_START].row),
      .pattern(solve_pattern),
      .rr(rr),
      .z(z),
      .dx(dx),
      .dphi(dphi),
      .z0(z0),
      .t(t),
      .x_fit(x_fit),
      .phi_fit(phi_fit)
  );

  // Chi-squared, cuts and duplicates
  dpf_tf_fit_chi2 #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_chi2 (
      .clk(clk),
      .cfg_bank(cfg.bank),
      .bank(context_q[CHI2_START].bank),
      .column(context_q[CHI2_START].column),
      .row(context_q[CHI2_START].row),
      .pattern(chi2_pattern),
      .rr(rr_q[CHI2_START]),
      .g(g_q[CHI2_START]),
      .z(z_q[CHI2_START]),
      .r(r_q[CHI2_START]),
      .dx(dx),
      .dphi(dphi),
      .z0(z0),
      .t(t),
      .x_fit(x_fit),
      .phi_fit(phi_fit),
      .kept(kept),
      .rejected(rejected),
      .duplicate(duplicate),
      .qc(qc)
  );

  // Track word
  dpf_tf_format #(
      .QC_STAGE(CHI2_LAT)
  ) u_format (
      .clk(clk),
      .cfg_bank(cfg.bank),
      .bank(context_q[CHI2_START].bank),
      .pattern(chi2_pattern),
      .z0(z0),
      .t(t),
      .x_fit(x_fit),
      .phi_fit(phi_fit),
      .qc(qc),
      .word(word)
  );

  // Pad to FIT_LAT
  always_ff @(posedge clk) begin
    kept_q <= kept;
    rejected_q <= rejected;
    duplicate_q <= duplicate;
  end

  assign result = '{kept: kept_q, rejected: rejected_q, duplicate: duplicate_q, word: word};

  always_ff @(posedge clk) begin
    result_q[WORD_READY+1] <= result;
    for (int k = WORD_READY + 2; k <= FIT_LAT; k++) begin
      result_q[k] <= result_q[k-1];
    end
  end

  assign track.start = start_q[FIT_LAT];
  assign track.valid = valid_q[FIT_LAT];
  assign track.kept = valid_q[FIT_LAT] && result_q[FIT_LAT].kept;
  assign track.rejected = valid_q[FIT_LAT] && result_q[FIT_LAT].rejected;
  assign track.duplicate = valid_q[FIT_LAT] && result_q[FIT_LAT].duplicate;
  assign track.word = result_q[FIT_LAT].word;

endmodule
