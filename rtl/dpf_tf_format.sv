// Track word of one fitted candidate: pT, eta, global phi, z0, quality, charge and hit pattern.
// pT comes from the reciprocal table after normalizing |x_fit| to its leading one, eta from the two asinh tables,
// and phi at r = 0 from the fitted phi moved by krt x_fit. The fields wait for the chi-squared grade qc, which
// arrives at stage QC_STAGE, and the word leaves one stage later.
module dpf_tf_format
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned QC_STAGE = 10
) (
    input logic clk,

    // Only kr, r_t and sector_phi are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dpf_tf_cfg_t cfg_bank[2],
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 0
    input logic bank,
    input logic [N_LAYERS-1:0] pattern,
    input logic signed [FIT_W-1:0] z0,
    input logic signed [FIT_W-1:0] t,
    input logic signed [X_FIT_W-1:0] x_fit,
    input logic signed [PHI_FIT_W-1:0] phi_fit,

    // Stage QC_STAGE
    input logic [1:0] qc,

    output logic [63:0] word
);

  localparam int unsigned FIELD_STAGE = 7;
  localparam int unsigned N_W = 17;
  localparam int unsigned LEAD_W = 5;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned A_W = 15;
  localparam int unsigned KRT_PROD_W = 16 + STUB_R_W;
  localparam int unsigned KRT_W = KRT_PROD_W - G_SHIFT;
  localparam int unsigned X_LO_W = 12;
  localparam int unsigned X_HI_W = X_FIT_W - X_LO_W;
  localparam int unsigned PHI0_W = 21;
  localparam int unsigned Z0_SUM_W = FIT_W + 1;
  localparam logic [N_W-1:0] N_MAX = N_W'(65536);
  localparam logic [A_W-1:0] A_MAX = A_W'(32767);
  localparam int unsigned ASINH_SPLIT = 8192;
  localparam int unsigned ASINH_W = 9;
  localparam int unsigned PART = 256;
  localparam int unsigned RECIP_PART = 128;

  // Output word fields but quality, ready at stage FIELD_STAGE
  typedef struct packed {
    logic [PT_W-1:0] pt;
    logic [ETA_W-1:0] eta;
    logic [PHI_W-1:0] phi;
    logic [Z0_W-1:0] z0;
    logic charge;
    logic [N_LAYERS-1:0] pattern;
  } fields_t;

  if (QC_STAGE <= FIELD_STAGE) begin : gen_qc_stage_check
    $error("dpf_tf_format: QC_STAGE must be above %0d", FIELD_STAGE);
  end

  logic [6:1] bank_q;
  logic [N_LAYERS-1:0] pattern_q[1:FIELD_STAGE];
  logic charge_q[1:FIELD_STAGE];
  logic signed [X_FIT_W-1:0] x_fit_q[1:2];
  logic signed [PHI_FIT_W-1:0] phi_fit_q[1:4];
  logic signed [Z0_SUM_W-1:0] z0_sum;
  logic [Z0_W-1:0] z0_field_q[1:FIELD_STAGE];

  // pT
  logic [X_FIT_W-1:0] x_mag_q;
  logic [N_W-1:0] n;
  logic [LEAD_W-1:0] lead;
  logic [N_W-1:0] n_q;
  logic [LEAD_W-1:0] lead_q[2:4];
  logic zero_q[2:4];
  logic [7:0] below_lead;
  logic [7:0] recip_index_q;
  logic [RECIP_W-1:0] recip_q;
  logic [RECIP_W-1:0] recip_shifted;
  logic [PT_W-1:0] pt_q[5:FIELD_STAGE];

  // eta
  logic [FIT_W:0] t_mag_q;
  logic t_neg_q[1:3];
  logic [A_W-1:0] a;
  logic [9:0] eta_index_q;
  logic [ASINH_W-1:0] asinh_lo_part[4];
  logic [ASINH_W-1:0] asinh_hi_part[3];
  logic [RECIP_W-1:0] recip_part[2];
  logic eta_high_q;
  logic [8:0] eta_mag_q;
  logic [ETA_W-1:0] eta_q[4:FIELD_STAGE];

  // Global phi
  logic [KRT_PROD_W-1:0] krt_prod_q;
  logic [KRT_W-1:0] krt_q;
  // Only the low 21 bits of this product reach phi0
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [KRT_W+X_HI_W:0] phi_prod_hi_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [KRT_W+X_LO_W-1:0] phi_prod_lo_q;
  logic [PHI0_W-1:0] phi_part_q;
  logic [PHI0_W-1:0] phi0_q;
  logic [PHI_W-1:0] phi_round_q;
  logic [PHI_W-1:0] phi_q;

  fields_t fields;
  fields_t fields_q[FIELD_STAGE+1:QC_STAGE];

  // Context
  always_ff @(posedge clk) begin
    bank_q <= {bank_q[5:1], bank};
    pattern_q[1] <= pattern;
    charge_q[1] <= x_fit < 0;
    x_fit_q[1] <= x_fit;
    x_fit_q[2] <= x_fit_q[1];
    phi_fit_q[1] <= phi_fit;
    for (int k = 2; k <= FIELD_STAGE; k++) begin
      pattern_q[k] <= pattern_q[k-1];
      charge_q[k]  <= charge_q[k-1];
    end
    for (int k = 2; k <= 4; k++) begin
      phi_fit_q[k] <= phi_fit_q[k-1];
    end
  end

  // z0 in 0.5 mm, rounded and clamped
  assign z0_sum = (Z0_SUM_W'(z0) + Z0_SUM_W'(4)) >>> 3;

  always_ff @(posedge clk) begin
    if (z0_sum > Z0_SUM_W'(511)) z0_field_q[1] <= Z0_W'(511);
    else if (z0_sum < -Z0_SUM_W'(512)) z0_field_q[1] <= Z0_W'(-512);
    else z0_field_q[1] <= z0_sum[Z0_W-1:0];
    for (int k = 2; k <= FIELD_STAGE; k++) begin
      z0_field_q[k] <= z0_field_q[k-1];
    end
  end

  // The tables are read in parts of at most 256 entries, because synthesis turns each into a ROM and stops on a
  // ROM above 4,096 bits
  for (genvar k = 0; k < 4; k++) begin : gen_asinh_lo
    localparam logic [PART-1:0][ASINH_W-1:0] TABLE = dpf_tf_tables_pkg::ASINH_LO[PART*k+:PART];
    assign asinh_lo_part[k] = TABLE[eta_index_q[7:0]];
  end

  for (genvar k = 0; k < 3; k++) begin : gen_asinh_hi
    localparam logic [PART-1:0][ASINH_W-1:0] TABLE = dpf_tf_tables_pkg::ASINH_HI[PART*k+:PART];
    assign asinh_hi_part[k] = TABLE[eta_index_q[7:0]];
  end

  for (genvar k = 0; k < 2; k++) begin : gen_recip
    localparam logic [RECIP_PART-1:0][RECIP_W-1:0] TABLE = dpf_tf_tables_pkg::RECIP[RECIP_PART*k+:RECIP_PART];
    assign recip_part[k] = TABLE[recip_index_q[6:0]];
  end

  // pT: |x_fit| clamped to 65536 and its leading one
  always_ff @(posedge clk) begin
    x_mag_q <= x_fit < 0 ? X_FIT_W'(-x_fit) : X_FIT_W'(x_fit);
  end

  assign n = x_mag_q > X_FIT_W'(N_MAX) ? N_MAX : x_mag_q[N_W-1:0];

  always_comb begin
    lead = '0;
    for (int i = 0; i < N_W; i++) begin
      if (n[i]) lead = LEAD_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    n_q <= n;
    lead_q[2] <= lead;
    zero_q[2] <= n == '0;
    lead_q[3] <= lead_q[2];
    lead_q[4] <= lead_q[3];
    zero_q[3] <= zero_q[2];
    zero_q[4] <= zero_q[3];
  end

  // Eight bits below the leading one, then the reciprocal
  assign below_lead = 8'((n_q << (LEAD_W'(N_W - 1) - lead_q[2])) >> 8);
  assign recip_shifted = recip_q >> lead_q[4];

  always_ff @(posedge clk) begin
    recip_index_q <= below_lead;
    recip_q <= recip_part[recip_index_q[7]];
    if (zero_q[4] || recip_shifted > RECIP_W'(16'hffff)) pt_q[5] <= 16'hffff;
    else pt_q[5] <= recip_shifted[PT_W-1:0];
    for (int k = 6; k <= FIELD_STAGE; k++) begin
      pt_q[k] <= pt_q[k-1];
    end
  end

  // eta from |t| clamped to 32767
  assign a = t_mag_q > (FIT_W + 1)'(A_MAX) ? A_MAX : t_mag_q[A_W-1:0];

  always_ff @(posedge clk) begin
    t_mag_q <= t < 0 ? -(FIT_W + 1)'(t) : (FIT_W + 1)'(t);
    t_neg_q[1] <= t < 0;
    t_neg_q[2] <= t_neg_q[1];
    t_neg_q[3] <= t_neg_q[2];

    eta_high_q <= a >= A_W'(ASINH_SPLIT);
    eta_index_q <= a >= A_W'(ASINH_SPLIT) ? 10'((a >> 5) - A_W'(ASINH_SPLIT / 32)) : 10'(a >> 3);

    eta_mag_q <= eta_high_q ? asinh_hi_part[eta_index_q[9:8]] : asinh_lo_part[eta_index_q[9:8]];
    eta_q[4] <= t_neg_q[3] ? -ETA_W'(eta_mag_q) : ETA_W'(eta_mag_q);
    for (int k = 5; k <= FIELD_STAGE; k++) begin
      eta_q[k] <= eta_q[k-1];
    end
  end

  // Global phi. The product krt x_fit is split at bit 12 of x_fit to keep each multiply near 16 x 16, and only
  // the low 21 bits of phi0 matter, so the sum wraps.
  always_ff @(posedge clk) begin
    krt_prod_q <= cfg_bank[bank].kr * cfg_bank[bank].r_t;
    krt_q <= KRT_W'(krt_prod_q >> G_SHIFT);

    phi_prod_hi_q <= $signed({1'b0, krt_q}) * $signed(x_fit_q[2][X_FIT_W-1:X_LO_W]);
    phi_prod_lo_q <= krt_q * x_fit_q[2][X_LO_W-1:0];

    phi_part_q <= PHI0_W'(phi_prod_hi_q) + PHI0_W'(phi_prod_lo_q >> X_LO_W);
    phi0_q <= PHI0_W'(phi_fit_q[4]) + phi_part_q;
    phi_round_q <= PHI_W'((phi0_q + PHI0_W'(1024)) >> 11);
    phi_q <= phi_round_q + cfg_bank[bank_q[6]].sector_phi;
  end

  // Fields wait for qc
  assign fields = '{
          pt: pt_q[FIELD_STAGE],
          eta: eta_q[FIELD_STAGE],
          phi: phi_q,
          z0: z0_field_q[FIELD_STAGE],
          charge: charge_q[FIELD_STAGE],
          pattern: pattern_q[FIELD_STAGE]
      };

  always_ff @(posedge clk) begin
    fields_q[FIELD_STAGE+1] <= fields;
    for (int k = FIELD_STAGE + 2; k <= QC_STAGE; k++) begin
      fields_q[k] <= fields_q[k-1];
    end
  end

  // Word
  always_ff @(posedge clk) begin
    word <= '0;
    word[OBJ_PT_LSB+:PT_W] <= fields_q[QC_STAGE].pt;
    word[OBJ_ETA_LSB+:ETA_W] <= fields_q[QC_STAGE].eta;
    word[OBJ_PHI_LSB+:PHI_W] <= fields_q[QC_STAGE].phi;
    word[OBJ_Z0_LSB+:Z0_W] <= fields_q[QC_STAGE].z0;
    word[OBJ_QUAL_LSB+:QUAL_W] <= {2'($countones(fields_q[QC_STAGE].pattern) - 3), qc};
    word[TRK_CHARGE_LSB] <= fields_q[QC_STAGE].charge;
    word[TRK_PATTERN_LSB+:N_LAYERS] <= fields_q[QC_STAGE].pattern;
  end

endmodule
