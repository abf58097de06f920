// Flat-ported dpf_tf_fit_sums for layout
module dpf_tf_fit_sums_flat
  import dpf_tf_pkg::*;
(
    input logic clk,

    input logic [N_WEIGHTS-1:0][FIT_W-1:0] weight,
    input logic [N_LAYERS-1:0][FIT_W-1:0] rr,
    input logic [N_LAYERS-1:0][STUB_Z_W-1:0] z,
    input logic [X_CENTRE_W-1:0] x_prod,
    input logic [PHI_CENTRE_W-1:0] phi_centre,

    output logic [FIT_W-1:0] dx,
    output logic [FIT_W-1:0] dphi,
    output logic [FIT_W-1:0] z0,
    output logic [FIT_W-1:0] t,
    output logic [X_FIT_W-1:0] x_fit,
    output logic [PHI_FIT_W-1:0] phi_fit
);

  logic signed [FIT_W-1:0] rr_array[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_array[N_LAYERS];

  for (genvar l = 0; l < N_LAYERS; l++) begin : gen_layer
    assign rr_array[l] = rr[l];
    assign z_array[l]  = z[l];
  end

  dpf_tf_fit_sums u_sums (
      .clk(clk),
      .weight(weight),
      .rr(rr_array),
      .z(z_array),
      .x_prod(x_prod),
      .phi_centre(phi_centre),
      .dx(dx),
      .dphi(dphi),
      .z0(z0),
      .t(t),
      .x_fit(x_fit),
      .phi_fit(phi_fit)
  );

endmodule
