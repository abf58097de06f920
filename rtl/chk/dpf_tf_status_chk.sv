// Event status checks of dpf_tf_status
module dpf_tf_status_chk
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic lanes_first,
    input logic lanes_last,
    input logic front_valid,
    input logic ready,

    input logic frame_start,
    input logic status_valid,
    /* verilator lint_off UNUSED */  // only the counts are checked here
    input dpf_tf_status_t status
    /* verilator lint_on UNUSED */
);

  localparam int unsigned FIRST_TO_FRAME = HEADER_CYCLE - 1 - ALIGN_START;
  localparam int unsigned FRONT_TO_FRAME = HEADER_CYCLE - 1 - FRONT_STAT_CYCLE;
  localparam int unsigned STAMPS = 4;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned PTR_W = $clog2(STAMPS);
  localparam int unsigned DUE_W = $clog2(STAMPS + 1);

  // Cycles of the tags whose frame is still due
  logic [STAMP_W-1:0] now_q;
  logic [STAMPS-1:0][STAMP_W-1:0] stamp_q;
  logic [PTR_W-1:0] push_ptr_q;
  logic [PTR_W-1:0] pop_ptr_q;
  logic [DUE_W-1:0] tags_q;
  logic [DUE_W-1:0] errors_q;
  logic [STAMP_W-1:0] age;

  assign age = now_q - stamp_q[pop_ptr_q];

  always_ff @(posedge clk) begin
    if (rst) begin
      now_q <= '0;
      push_ptr_q <= '0;
      pop_ptr_q <= '0;
      tags_q <= '0;
      errors_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (lanes_first) begin
        stamp_q[push_ptr_q] <= now_q;
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (frame_start) pop_ptr_q <= pop_ptr_q + 1'b1;
      tags_q   <= tags_q + DUE_W'(lanes_first) - DUE_W'(frame_start);
      errors_q <= errors_q + DUE_W'(lanes_last) - DUE_W'(frame_start);
    end
  end

  // Cycles since the last front counts
  logic front_seen_q;
  logic [STAMP_W-1:0] front_age_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      front_seen_q <= 1'b0;
      front_age_q  <= '0;
    end else if (front_valid) begin
      front_seen_q <= 1'b1;
      front_age_q  <= STAMP_W'(1);
    end else if (front_age_q != '1) begin
      front_age_q <= front_age_q + 1'b1;
    end
  end

  // Balance of every lane
  for (genvar k = 0; k < N_LANES; k++) begin : g_lane
    a_balance :
    assert property (@(posedge clk) disable iff (rst) status_valid |->
                     32'(status.candidates[k]) == 32'(status.truncated[k]) + 32'(status.rejected[k]) +
                     32'(status.duplicates[k]) + 32'(status.tracks[k]));

    a_truncated :
    assert property (@(posedge clk) disable iff (rst) status_valid |->
                     32'(status.truncated[k]) ==
                     (32'(status.candidates[k]) > LANE_TRACKS ? 32'(status.candidates[k]) - LANE_TRACKS : 0));
  end

  // Schedule
  a_frame_on_time :
  assert property (@(posedge clk) disable iff (rst) frame_start |-> tags_q != '0 && age == STAMP_W'(FIRST_TO_FRAME));

  a_frame_not_late :
  assert property (@(posedge clk) disable iff (rst) tags_q != '0 |-> age <= STAMP_W'(FIRST_TO_FRAME));

  a_frame_after_front :
  assert property (@(posedge clk) disable iff (rst) frame_start |->
                   front_seen_q && front_age_q == STAMP_W'(FRONT_TO_FRAME));

  // The cycle after a reset is not compared with the reset cycle, which still holds the state from before it
  a_status_after_frame :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> status_valid == $past(frame_start));

  a_ready_before_frame :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> frame_start == $past(ready));

  // Tag table
  a_tag_room :
  assert property (@(posedge clk) disable iff (rst) tags_q < DUE_W'(STAMPS));

  a_errors_behind_tags :
  assert property (@(posedge clk) disable iff (rst) errors_q <= tags_q);

  a_errors_before_frame :
  assert property (@(posedge clk) disable iff (rst) frame_start |-> errors_q != '0);

endmodule

bind dpf_tf_status dpf_tf_status_chk u_status_chk (
    .clk(clk),
    .rst(rst),
    .lanes_first(lanes.first),
    .lanes_last(lanes.last),
    .front_valid(front.valid),
    .ready(ready),
    .frame_start(frame_start),
    .status_valid(status_valid),
    .status(status)
);
