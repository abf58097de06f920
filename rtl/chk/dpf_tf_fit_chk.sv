// Assertions of the track finder's fit lane
module dpf_tf_fit_chk
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic cand_start,
    input logic cand_valid,

    input logic track_start,
    input logic track_valid,
    input logic track_kept,
    input logic track_rejected,
    input logic track_duplicate,
    input logic [63:TRK_PATTERN_LSB] track_word_high
);

  localparam int unsigned EVENT_COUNT_W = CAND_W;

  logic [FIT_LAT:1] past_start;
  logic [FIT_LAT:1] past_valid;
  logic [EVENT_COUNT_W-1:0] cand_count;
  logic [EVENT_COUNT_W-1:0] result_count;
  logic [EVENT_COUNT_W-1:0] last_cand_count;
  logic cand_seen;
  logic cand_closed;
  logic result_seen;

  // Candidate strobes delayed by FIT_LAT
  always_ff @(posedge clk) begin
    if (rst) begin
      past_start <= '0;
      past_valid <= '0;
    end else begin
      past_start <= {past_start[FIT_LAT-1:1], cand_start};
      past_valid <= {past_valid[FIT_LAT-1:1], cand_valid};
    end
  end

  // Candidates and results of the event in progress. The count of an event is closed at the next start, which
  // comes before that next event's first result because FIT_LAT is shorter than a slot.
  always_ff @(posedge clk) begin
    if (rst) begin
      cand_count <= '0;
      result_count <= '0;
      last_cand_count <= '0;
      cand_seen <= 1'b0;
      cand_closed <= 1'b0;
      result_seen <= 1'b0;
    end else begin
      if (cand_start) begin
        cand_count <= EVENT_COUNT_W'(cand_valid);
        last_cand_count <= cand_count;
        cand_seen <= 1'b1;
        cand_closed <= cand_seen;
      end else begin
        cand_count <= cand_count + EVENT_COUNT_W'(cand_valid);
      end
      if (track_start) begin
        result_count <= EVENT_COUNT_W'(track_valid);
        result_seen  <= 1'b1;
      end else begin
        result_count <= result_count + EVENT_COUNT_W'(track_valid);
      end
    end
  end

  // Start spacing
  a_cand_start_spacing :
  assert property (@(posedge clk) disable iff (rst) cand_start |=> !cand_start [* SLOT_CYCLES - 1]);

  a_track_start_spacing :
  assert property (@(posedge clk) disable iff (rst) track_start |=> !track_start [* SLOT_CYCLES - 1]);

  // Latency
  a_start_latency :
  assert property (@(posedge clk) disable iff (rst) track_start == past_start[FIT_LAT]);

  a_valid_latency :
  assert property (@(posedge clk) disable iff (rst) track_valid == past_valid[FIT_LAT]);

  // Candidates of an event follow its start without a gap, at most LANE_TRACKS of them
  a_cand_contiguous :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && cand_valid && !cand_start |-> $past(cand_valid));

  a_cand_limit :
  assert property (@(posedge clk) disable iff (rst) cand_valid |-> cand_count < EVENT_COUNT_W'(LANE_TRACKS) ||
      cand_start);

  // Exactly one outcome per result, and none without one
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) track_valid |-> $onehot(
      {track_kept, track_rejected, track_duplicate}
  ));

  a_no_outcome :
  assert property (@(posedge clk) disable iff (rst) !track_valid |->
      !track_kept && !track_rejected && !track_duplicate);

  // Results per event
  a_result_count :
  assert property (@(posedge clk) disable iff (rst) track_start && result_seen && cand_closed |->
      result_count == last_cand_count);

  // Kept words carry a pattern of four or more layers and a zero top
  a_word_pattern :
  assert property (@(posedge clk) disable iff (rst) track_kept |-> $countones(
      track_word_high[TRK_PATTERN_LSB+:N_LAYERS]
  ) >= 4 && track_word_high[63:TRK_PATTERN_LSB+N_LAYERS] == '0);

endmodule

bind dpf_tf_fit_lane dpf_tf_fit_chk u_fit_chk (
    .clk(clk),
    .rst(rst),
    .cand_start(cand.start),
    .cand_valid(cand.valid),
    .track_start(track.start),
    .track_valid(track.valid),
    .track_kept(track.kept),
    .track_rejected(track.rejected),
    .track_duplicate(track.duplicate),
    .track_word_high(track.word[63:dpf_tf_pkg::TRK_PATTERN_LSB])
);
