// Flat-ported dpf_region_route for layout
module dpf_region_route_flat
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6
) (
    input logic clk,
    input logic rst,

    input logic lanes_first,
    input logic lanes_last,
    input logic [5:0] lanes_index,
    input logic [N_LINKS-1:0] lanes_valid,
    input logic [N_LINKS-1:0][63:0] lanes_word,
    input logic [EVENT_ID_W-1:0] lanes_event_id,
    input logic [BX_W-1:0] lanes_bx,
    input logic lanes_bank,
    input logic [EPOCH_W-1:0] lanes_epoch,
    input logic lanes_id_learned,
    input logic [3*N_LINKS-1:0] lanes_link_flags,
    input logic lanes_timing_err,
    input logic [COUNT_W-1:0] lanes_drops,
    input logic lanes_major_valid,
    input logic [EVENT_ID_W-1:0] lanes_major_id,

    input logic [1:0][N_REGIONS-1:0][ETA_W-1:0] cfg_eta_lo,
    input logic [1:0][N_REGIONS-1:0][ETA_W-1:0] cfg_eta_hi,
    input logic [1:0][N_REGIONS-1:0][PHI_W-1:0] cfg_phi_lo,
    input logic [1:0][N_REGIONS-1:0][PHI_W-1:0] cfg_phi_hi,
    input logic [1:0][7:0] cfg_halo_eta,
    input logic [1:0][7:0] cfg_halo_phi,

    output logic first_q,
    output logic last_q,
    output logic [N_LINKS-1:0] valid_q,
    output dpf_obj_t [N_LINKS-1:0] obj_q,
    output logic [N_LINKS-1:0][N_REGIONS-1:0] home_q,
    output logic [N_LINKS-1:0][N_REGIONS-1:0] halo_q
);

  dpf_lane_if #(.LINKS(N_LINKS)) lanes ();
  dpf_cfg_if cfg ();

  assign lanes.first = lanes_first;
  assign lanes.last = lanes_last;
  assign lanes.index = lanes_index;
  assign lanes.valid = lanes_valid;
  assign lanes.word = lanes_word;
  assign lanes.event_id = lanes_event_id;
  assign lanes.bx = lanes_bx;
  assign lanes.bank = lanes_bank;
  assign lanes.epoch = lanes_epoch;
  assign lanes.id_learned = lanes_id_learned;
  assign lanes.link_flags = lanes_link_flags;
  assign lanes.timing_err = lanes_timing_err;
  assign lanes.drops = lanes_drops;
  assign lanes.major_valid = lanes_major_valid;
  assign lanes.major_id = lanes_major_id;

  // Only the fields the unit reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    assign cfg.bank[b].halo_eta = cfg_halo_eta[b];
    assign cfg.bank[b].halo_phi = cfg_halo_phi[b];
    for (genvar r = 0; r < N_REGIONS; r++) begin : gen_region
      assign cfg.bank[b].region[r].eta_lo = cfg_eta_lo[b][r];
      assign cfg.bank[b].region[r].eta_hi = cfg_eta_hi[b][r];
      assign cfg.bank[b].region[r].phi_lo = cfg_phi_lo[b][r];
      assign cfg.bank[b].region[r].phi_hi = cfg_phi_hi[b][r];
    end
  end

  dpf_region_route #(
      .N_REGIONS(N_REGIONS)
  ) u_region_route (
      .clk(clk),
      .rst(rst),
      .lanes(lanes),
      .cfg(cfg),
      .first_q(first_q),
      .last_q(last_q),
      .valid_q(valid_q),
      .obj_q(obj_q),
      .home_q(home_q),
      .halo_q(halo_q)
  );

endmodule
