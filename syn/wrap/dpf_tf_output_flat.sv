// Flat-ported dpf_tf_output for synthesis
module dpf_tf_output_flat
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic track_start,
    input logic track_valid,
    input logic track_kept,
    input logic track_rejected,
    input logic track_duplicate,
    input logic [63:0] track_word,

    input logic frame_start,
    input logic [63:0] frame_header,

    output logic [TRACKS_W-1:0] kept,
    output logic [TRACKS_W-1:0] rejected,
    output logic [TRACKS_W-1:0] duplicates,

    output logic out_valid,
    output logic out_eoe,
    output logic [63:0] out_data
);

  dpf_tf_track_if track ();

  assign track.start = track_start;
  assign track.valid = track_valid;
  assign track.kept = track_kept;
  assign track.rejected = track_rejected;
  assign track.duplicate = track_duplicate;
  assign track.word = track_word;

  dpf_tf_output u_output (
      .clk(clk),
      .rst(rst),
      .track(track),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .kept(kept),
      .rejected(rejected),
      .duplicates(duplicates),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data)
  );

endmodule
