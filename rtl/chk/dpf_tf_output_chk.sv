// Output FIFO and frame checks of dpf_tf_output
module dpf_tf_output_chk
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
    input logic counting,
    input logic closing,
    input logic [TRACKS_W-1:0] kept,
    input logic [TRACKS_W-1:0] rejected,
    input logic [TRACKS_W-1:0] duplicates,

    input logic write_enable,
    input logic read_enable,
    input logic [$clog2(OUT_FIFO_DEPTH)-1:0] write_ptr,
    input logic [$clog2(OUT_FIFO_DEPTH)-1:0] read_ptr,

    input logic frame_start,
    input logic out_valid,
    input logic out_eoe,
    input logic [63:0] out_data
);

  localparam int unsigned HEADER_DELAY = HEADER_CYCLE - READOUT_START - FIT_LAT;

  // Occupancy as the enables see it. An event is read from S + HEADER_CYCLE - 1, and by then the next event, one
  // slot later, has written its first HEADER_DELAY - 1 - SLOT_CYCLES = 3 words, so the peak is 64 + 3 = 67.
  localparam int unsigned PEAK = LANE_TRACKS + HEADER_DELAY - 1 - SLOT_CYCLES;
  localparam int unsigned OCCUPANCY_W = $clog2(OUT_FIFO_DEPTH + 2);
  localparam int unsigned STAMPS = 4;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned PTR_W = $clog2(STAMPS);
  localparam int unsigned DUE_W = $clog2(STAMPS + 1);

  // FIFO occupancy from the enables
  logic [OCCUPANCY_W-1:0] occupancy_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OCCUPANCY_W'(write_enable) - OCCUPANCY_W'(read_enable);
    end
  end

  // Frame position
  logic in_frame_q;
  logic header;
  logic [HDR_COUNT_W-1:0] count;
  logic [HDR_COUNT_W-1:0] left_q;

  assign header = out_valid && !in_frame_q;
  assign count  = out_data[HDR_COUNT_LSB+:HDR_COUNT_W];

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame_q <= 1'b0;
      left_q <= '0;
    end else if (out_valid) begin
      in_frame_q <= !out_eoe;
      left_q <= header ? count : left_q - 1'b1;
    end
  end

  // Cycles of the track starts whose header is still due
  logic [STAMP_W-1:0] now_q;
  logic [STAMPS-1:0][STAMP_W-1:0] stamp_q;
  logic [PTR_W-1:0] push_ptr_q;
  logic [PTR_W-1:0] pop_ptr_q;
  logic [DUE_W-1:0] due_q;
  logic [STAMP_W-1:0] age;

  assign age = now_q - stamp_q[pop_ptr_q];

  always_ff @(posedge clk) begin
    if (rst) begin
      now_q <= '0;
      push_ptr_q <= '0;
      pop_ptr_q <= '0;
      due_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (track_start) begin
        stamp_q[push_ptr_q] <= now_q;
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (header) pop_ptr_q <= pop_ptr_q + 1'b1;
      due_q <= due_q + DUE_W'(track_start) - DUE_W'(header);
    end
  end

  // Fit results
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) track_valid |-> $onehot(
      {track_kept, track_rejected, track_duplicate}
  ));

  a_result_in_window :
  assert property (@(posedge clk) disable iff (rst) track_valid |-> counting);

  // FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst) write_enable && !read_enable |->
                   occupancy_q < OCCUPANCY_W'(OUT_FIFO_DEPTH));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst) read_enable |-> occupancy_q != '0);

  a_fifo_peak :
  assert property (@(posedge clk) disable iff (rst) occupancy_q <= OCCUPANCY_W'(PEAK));

  a_fifo_no_collision :
  assert property (@(posedge clk) disable iff (rst) write_enable && read_enable |-> write_ptr != read_ptr);

  // Frames
  a_header_on_time :
  assert property (@(posedge clk) disable iff (rst) header |-> due_q != '0 && age == STAMP_W'(HEADER_DELAY));

  a_header_not_late :
  assert property (@(posedge clk) disable iff (rst) due_q != '0 |-> age <= STAMP_W'(HEADER_DELAY));

  a_stamps_room :
  assert property (@(posedge clk) disable iff (rst) due_q < DUE_W'(STAMPS));

  // The cycle after a reset is not compared with the reset cycle, which still holds the state from before it
  a_header_after_start :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> header == $past(frame_start));

  a_header_type :
  assert property (@(posedge clk) disable iff (rst) header |-> out_data[HDR_TYPE_LSB+:HDR_TYPE_W] == TYPE_TRACK_OUT);

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) header |-> count <= HDR_COUNT_W'(LANE_TRACKS));

  a_frame_contiguous :
  assert property (@(posedge clk) disable iff (rst) in_frame_q |-> out_valid);

  a_no_extra_word :
  assert property (@(posedge clk) disable iff (rst) out_valid && !header |-> left_q != '0);

  a_eoe_on_last :
  assert property (@(posedge clk) disable iff (rst) out_valid |->
                   out_eoe == (header ? count == '0 : left_q == HDR_COUNT_W'(1)));

  a_eoe_valid :
  assert property (@(posedge clk) disable iff (rst) out_eoe |-> out_valid);

  // Shadow of the FIFO
  // Every written word is kept with its cycle until a track word leaves the link, which must be the oldest one,
  // so words leave in the order written, none is lost or repeated, and none waits past its header.
  localparam int unsigned SHADOW_W = $clog2(OUT_FIFO_DEPTH);

  logic [63:0] shadow_q[OUT_FIFO_DEPTH];
  logic [STAMP_W-1:0] written_q[OUT_FIFO_DEPTH];
  logic [SHADOW_W-1:0] shadow_in_q;
  logic [SHADOW_W-1:0] shadow_out_q;
  logic [OCCUPANCY_W-1:0] shadow_count_q;
  logic leaving;

  assign leaving = out_valid && !header;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_in_q <= '0;
      shadow_out_q <= '0;
      shadow_count_q <= '0;
    end else begin
      if (write_enable) shadow_in_q <= shadow_in_q + 1'b1;
      if (leaving) shadow_out_q <= shadow_out_q + 1'b1;
      shadow_count_q <= shadow_count_q + OCCUPANCY_W'(write_enable) - OCCUPANCY_W'(leaving);
    end
    if (write_enable) begin
      shadow_q[shadow_in_q]  <= track_word;
      written_q[shadow_in_q] <= now_q;
    end
  end

  a_word_order :
  assert property (@(posedge clk) disable iff (rst) leaving |->
                   shadow_count_q != '0 && out_data == shadow_q[shadow_out_q]);

  a_word_leaves :
  assert property (@(posedge clk) disable iff (rst) shadow_count_q != '0 |->
                   now_q - written_q[shadow_out_q] <= STAMP_W'(HEADER_DELAY + 1));

  // Lane counts, one per fitted result of the window
  logic [31:0] kept_q;
  logic [31:0] rejected_q;
  logic [31:0] duplicates_q;
  logic [31:0] results_q;
  logic [31:0] kept_now;
  logic [31:0] rejected_now;
  logic [31:0] duplicates_now;
  logic [31:0] results_now;

  assign kept_now = (track_start ? 0 : kept_q) + 32'(counting && track_kept);
  assign rejected_now = (track_start ? 0 : rejected_q) + 32'(counting && track_rejected);
  assign duplicates_now = (track_start ? 0 : duplicates_q) + 32'(counting && track_duplicate);
  assign results_now = (track_start ? 0 : results_q) + 32'(counting && track_valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      kept_q <= 0;
      rejected_q <= 0;
      duplicates_q <= 0;
      results_q <= 0;
    end else begin
      results_q <= results_now;
      kept_q <= kept_now;
      rejected_q <= rejected_now;
      duplicates_q <= duplicates_now;
    end
  end

  a_lane_counts :
  assert property (@(posedge clk) disable iff (rst) closing |=> 32'(kept) == $past(
      kept_now
  ) && 32'(rejected) == $past(
      rejected_now
  ) && 32'(duplicates) == $past(
      duplicates_now
  ));

  a_lane_balance :
  assert property (@(posedge clk) disable iff (rst) closing |=> 32'(kept) + 32'(rejected) + 32'(duplicates) == $past(
      results_now
  ));

endmodule

bind dpf_tf_output dpf_tf_output_chk u_output_chk (
    .clk(clk),
    .rst(rst),
    .track_start(track.start),
    .track_valid(track.valid),
    .track_kept(track.kept),
    .track_rejected(track.rejected),
    .track_duplicate(track.duplicate),
    .track_word(track.word),
    .counting(counting),
    .closing(closing),
    .kept(kept),
    .rejected(rejected),
    .duplicates(duplicates),
    .write_enable(write_enable),
    .read_enable(read_enable),
    .write_ptr(write_ptr_q),
    .read_ptr(read_ptr_q),
    .frame_start(frame_start),
    .out_valid(out_valid),
    .out_eoe(out_eoe),
    .out_data(out_data)
);
