// Home region and halo membership of the objects on the lanes.
// The bounds of both live banks are pre-digested into registers every cycle, so the lane cycle only pays for one
// subtract and compare per region plus the home priority pick. Results are registered with the decoded objects.
module dpf_region_route
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6
) (
    input logic clk,
    input logic rst,
    dpf_lane_if.sink lanes,
    dpf_cfg_if.sink cfg,
    output logic first_q,
    output logic last_q,
    output logic [N_LINKS-1:0] valid_q,
    output dpf_obj_t [N_LINKS-1:0] obj_q,
    output logic [N_LINKS-1:0][N_REGIONS-1:0] home_q,
    output logic [N_LINKS-1:0][N_REGIONS-1:0] halo_q
);

  localparam int unsigned ETA_EXT_W = ETA_W + 2;
  localparam int unsigned PHI_EXT_W = PHI_W + 1;

  typedef struct packed {
    logic signed [ETA_W-1:0] eta_lo;
    logic signed [ETA_W-1:0] eta_hi;
    logic [PHI_W-1:0] phi_lo;
    logic [PHI_W-1:0] phi_span;
    logic signed [ETA_EXT_W-1:0] ext_eta_lo;
    logic signed [ETA_EXT_W-1:0] ext_eta_hi;
    logic [PHI_W-1:0] ext_phi_lo;
    logic [PHI_EXT_W-1:0] ext_phi_span;
  } bounds_t;

  bounds_t [1:0][N_REGIONS-1:0] bounds;
  logic [N_LINKS-1:0][N_REGIONS-1:0] core;
  logic [N_LINKS-1:0][N_REGIONS-1:0] extended;
  logic [N_LINKS-1:0][N_REGIONS-1:0] home;
  dpf_obj_t [N_LINKS-1:0] obj;

  // Bounds of both banks
  // These lag the live banks by a cycle. That is safe because a bank is only rewritten while no event using it is in
  // flight, and the first lane cycle of an event comes 17 cycles after its slot start.
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < N_REGIONS; r++) begin
        bounds[b][r].eta_lo <= cfg.bank[b].region[r].eta_lo;
        bounds[b][r].eta_hi <= cfg.bank[b].region[r].eta_hi;
        bounds[b][r].phi_lo <= cfg.bank[b].region[r].phi_lo;
        bounds[b][r].phi_span <= cfg.bank[b].region[r].phi_hi - cfg.bank[b].region[r].phi_lo;
        bounds[b][r].ext_eta_lo <= ETA_EXT_W'(cfg.bank[b].region[r].eta_lo) - ETA_EXT_W'(cfg.bank[b].halo_eta);
        bounds[b][r].ext_eta_hi <= ETA_EXT_W'(cfg.bank[b].region[r].eta_hi) + ETA_EXT_W'(cfg.bank[b].halo_eta);
        bounds[b][r].ext_phi_lo <= cfg.bank[b].region[r].phi_lo - PHI_W'(cfg.bank[b].halo_phi);
        bounds[b][r].ext_phi_span <= PHI_EXT_W'(PHI_W'(cfg.bank[b].region[r].phi_hi - cfg.bank[b].region[r].phi_lo)) +
            PHI_EXT_W'({cfg.bank[b].halo_phi, 1'b0});
      end
    end
  end

  // Region tests
  always_comb begin
    for (int l = 0; l < N_LINKS; l++) begin
      obj[l] = dpf_decode(lanes.word[l]);
      for (int r = 0; r < N_REGIONS; r++) begin
        bounds_t region;
        logic [PHI_W-1:0] core_offset;
        logic [PHI_W-1:0] ext_offset;
        region = bounds[lanes.bank][r];
        core_offset = obj[l].phi - region.phi_lo;
        ext_offset = obj[l].phi - region.ext_phi_lo;
        core[l][r] = obj[l].eta >= region.eta_lo && obj[l].eta <= region.eta_hi && core_offset <= region.phi_span;
        extended[l][r] = ETA_EXT_W'(obj[l].eta) >= region.ext_eta_lo && ETA_EXT_W'(obj[l].eta) <= region.ext_eta_hi &&
            PHI_EXT_W'(ext_offset) <= region.ext_phi_span;
      end
    end
  end

  // Lowest core wins
  always_comb begin
    for (int l = 0; l < N_LINKS; l++) begin
      home[l] = core[l] & (~core[l] + N_REGIONS'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      first_q <= 1'b0;
      last_q  <= 1'b0;
      valid_q <= '0;
    end else begin
      first_q <= lanes.first;
      last_q  <= lanes.last;
      valid_q <= lanes.valid;
    end
  end

  always_ff @(posedge clk) begin
    obj_q <= obj;
    for (int l = 0; l < N_LINKS; l++) begin
      home_q[l] <= lanes.valid[l] ? home[l] : '0;
      halo_q[l] <= lanes.valid[l] ? extended[l] & ~home[l] : '0;
    end
  end

endmodule
