// Pile-up sum term of one neutral and charged pair, six stages from positions to shifted term
module dpf_puppi_term
  import dpf_pkg::*;
#(
    parameter int unsigned ACC_W = 54
) (
    input logic clk,

    // Stage 0
    input logic signed [ETA_W-1:0] neutral_eta,
    input logic [PHI_W-1:0] neutral_phi,
    input logic signed [ETA_W-1:0] charged_eta,
    input logic [PHI_W-1:0] charged_phi,

    // Stage 1
    input logic [CONE_W-1:0] cone_pu,
    input logic [CONE_W-1:0] dr2_min,

    // Stage 3
    input logic charged_use,
    input logic [9:0] charged_mant,
    input logic signed [5:0] charged_exp,

    output logic [ACC_W-1:0] term
);

  localparam int unsigned DELTA_W = 7;

  logic signed [ETA_W:0] delta_eta;
  logic signed [PHI_W-1:0] delta_phi;
  logic [ETA_W:0] abs_eta;
  logic [PHI_W:0] abs_phi;
  logic [DELTA_W-1:0] abs_eta_q;
  logic [DELTA_W-1:0] abs_phi_q;

  logic [DR2_W-2:0] eta_square;
  logic [DR2_W-2:0] phi_square;
  logic [DR2_W-1:0] dr2_q;
  logic [CONE_W-1:0] cone_pu_q;
  logic [CONE_W-1:0] dr2_min_q;

  logic [DR2_W-1:0] distance;
  logic [3:0] distance_lead;
  logic [DR2_W-1:0] distance_norm;
  logic in_cone_q;
  logic signed [4:0] distance_exp_q;
  logic [5:0] recip_index_q;

  logic use_q;
  logic [9:0] recip_q;
  logic [9:0] mant_q;
  logic signed [5:0] shift_q;

  logic use_prod_q;
  logic [19:0] prod_q;
  logic signed [5:0] shift_prod_q;

  // Saturated deltas
  always_comb begin
    delta_eta = {neutral_eta[ETA_W-1], neutral_eta} - {charged_eta[ETA_W-1], charged_eta};
    delta_phi = neutral_phi - charged_phi;
    abs_eta   = delta_eta < 0 ? -delta_eta : delta_eta;
    abs_phi   = delta_phi < 0 ? -{delta_phi[PHI_W-1], delta_phi} : {1'b0, delta_phi};
  end

  always_ff @(posedge clk) begin
    abs_eta_q <= abs_eta > (ETA_W + 1)'(DELTA_CAP) ? DELTA_W'(DELTA_CAP) : abs_eta[DELTA_W-1:0];
    abs_phi_q <= abs_phi > (PHI_W + 1)'(DELTA_CAP) ? DELTA_W'(DELTA_CAP) : abs_phi[DELTA_W-1:0];
  end

  // Distance
  assign eta_square = abs_eta_q * abs_eta_q;
  assign phi_square = abs_phi_q * abs_phi_q;

  always_ff @(posedge clk) begin
    dr2_q <= eta_square + phi_square;
    cone_pu_q <= cone_pu;
    dr2_min_q <= dr2_min;
  end

  // Cone test and normalized distance
  always_comb begin
    distance = dr2_q;
    if (distance < DR2_W'(dr2_min_q)) distance = DR2_W'(dr2_min_q);
    if (distance == '0) distance = DR2_W'(1);
    distance_lead = '0;
    for (int i = 0; i < DR2_W; i++) begin
      if (distance[i]) distance_lead = 4'(i);
    end
    distance_norm = distance << (4'(DR2_W - 1) - distance_lead);
  end

  always_ff @(posedge clk) begin
    in_cone_q <= dr2_q <= DR2_W'(cone_pu_q);
    distance_exp_q <= $signed({1'b0, distance_lead}) - 5'sd9;
    recip_index_q <= 6'(distance_norm >> (DR2_W - 7));
  end

  // Reciprocal and shift
  always_ff @(posedge clk) begin
    use_q   <= in_cone_q && charged_use;
    recip_q <= dpf_tables_pkg::RECIP_TABLE[recip_index_q];
    mant_q  <= charged_mant;
    shift_q <= charged_exp - {distance_exp_q[4], distance_exp_q} - 6'sd3;
  end

  // Product
  always_ff @(posedge clk) begin
    use_prod_q <= use_q;
    prod_q <= mant_q * recip_q;
    shift_prod_q <= shift_q;
  end

  // Term
  always_ff @(posedge clk) begin
    if (!use_prod_q) begin
      term <= '0;
    end else if (shift_prod_q >= 0) begin
      term <= ACC_W'(prod_q) << shift_prod_q;
    end else begin
      term <= ACC_W'(prod_q >> (-shift_prod_q));
    end
  end

endmodule
