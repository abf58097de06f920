// Distance unit of the linker scan, one cluster against one track
module dpf_linker_dist
  import dpf_pkg::*;
(
    input logic clk,

    input logic pair_ok,
    input logic signed [ETA_W-1:0] cluster_eta,
    input logic [PHI_W-1:0] cluster_phi,
    input logic signed [ETA_W-1:0] track_eta,
    input logic [PHI_W-1:0] track_phi,

    // Sampled three cycles after the pair, by the compare stage
    input logic [CONE_W-1:0] cone,

    output logic in_cone,
    output logic [DR2_W-1:0] dr2
);

  localparam int unsigned MAG_W = $clog2(DELTA_CAP + 1);
  localparam int unsigned SQUARE_W = 2 * MAG_W;

  logic [ETA_W:0] eta_diff;
  logic [ETA_W:0] eta_abs;
  logic [PHI_W-1:0] phi_diff;
  logic [PHI_W-1:0] phi_abs;

  logic [MAG_W-1:0] eta_mag;
  logic [MAG_W-1:0] phi_mag;
  logic [SQUARE_W-1:0] eta_square;
  logic [SQUARE_W-1:0] phi_square;
  logic [DR2_W-1:0] sum;
  logic [2:0] ok_pipe;

  // Subtract and saturate
  always_comb begin
    eta_diff = {cluster_eta[ETA_W-1], cluster_eta} - {track_eta[ETA_W-1], track_eta};
    eta_abs  = eta_diff[ETA_W] ? -eta_diff : eta_diff;
    phi_diff = cluster_phi - track_phi;
    phi_abs  = phi_diff[PHI_W-1] ? -phi_diff : phi_diff;
  end

  always_ff @(posedge clk) begin
    eta_mag <= (eta_abs > (ETA_W + 1)'(DELTA_CAP)) ? MAG_W'(DELTA_CAP) : eta_abs[MAG_W-1:0];
    phi_mag <= (phi_abs > PHI_W'(DELTA_CAP)) ? MAG_W'(DELTA_CAP) : phi_abs[MAG_W-1:0];
    ok_pipe[0] <= pair_ok;
  end

  // Square
  always_ff @(posedge clk) begin
    eta_square <= eta_mag * eta_mag;
    phi_square <= phi_mag * phi_mag;
    ok_pipe[1] <= ok_pipe[0];
  end

  // Add
  always_ff @(posedge clk) begin
    sum <= DR2_W'(eta_square) + DR2_W'(phi_square);
    ok_pipe[2] <= ok_pipe[1];
  end

  // Compare with the cone
  always_ff @(posedge clk) begin
    in_cone <= ok_pipe[2] && (sum <= DR2_W'(cone));
    dr2 <= sum;
  end

endmodule
