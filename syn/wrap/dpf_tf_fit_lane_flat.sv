// Flat-ported dpf_tf_fit_lane for synthesis
module dpf_tf_fit_lane_flat
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,
    input logic rst,
    input logic cand_start,
    input logic cand_valid,
    input logic [4:0] cand_column,
    input logic [5:0] cand_row,
    input dpf_tf_cell_t [N_LAYERS-1:0] cand_cells,
    input logic [1:0] cand_store_buffer,
    input logic cand_bank,
    output logic [1:0] fetch_buffer,
    output logic [N_LAYERS-1:0][IDS_PER_CELL-1:0][STUB_ID_W-1:0] fetch_id,
    input dpf_tf_stub_t [N_LAYERS-1:0][IDS_PER_CELL-1:0] fetch_stub,
    input dpf_tf_cfg_t bank0,
    input dpf_tf_cfg_t bank1,
    output logic track_start,
    output logic track_valid,
    output logic track_kept,
    output logic track_rejected,
    output logic track_duplicate,
    output logic [63:0] track_word
);
  dpf_tf_cand_if cand ();
  dpf_tf_fetch_if fetch ();
  dpf_tf_cfg_if cfg ();
  dpf_tf_track_if track ();
  assign cand.start = cand_start;
  assign cand.valid = cand_valid;
  assign cand.column = cand_column;
  assign cand.row = cand_row;
  assign cand.cells = cand_cells;
  assign cand.store_buffer = cand_store_buffer;
  assign cand.bank = cand_bank;
  assign fetch_buffer = fetch.buffer;
  assign fetch_id = fetch.id;
  assign fetch.stub = fetch_stub;
  assign cfg.bank[0] = bank0;
  assign cfg.bank[1] = bank1;
  assign track_start = track.start;
  assign track_valid = track.valid;
  assign track_kept = track.kept;
  assign track_rejected = track.rejected;
  assign track_duplicate = track.duplicate;
  assign track_word = track.word;
  dpf_tf_fit_lane #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_lane (
      .clk  (clk),
      .rst  (rst),
      .cand (cand),
      .fetch(fetch),
      .cfg  (cfg),
      .track(track)
  );
endmodule
