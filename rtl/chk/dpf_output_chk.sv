// Output frame checks
module dpf_output_chk
  import dpf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic sorted_valid,
    input logic sending,
    input logic out_valid,
    input logic out_first,
    input logic out_last,
    input logic event_done
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS + 2);

  // Words of the current frame before this one, and cycles since its first word
  logic [WORD_W-1:0] word_count_q;
  logic [WORD_W-1:0] since_first_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      word_count_q  <= '0;
      since_first_q <= '0;
    end else begin
      if (out_first) begin
        word_count_q <= WORD_W'(1);
      end else if (out_valid) begin
        word_count_q <= word_count_q + WORD_W'(1);
      end
      if (out_first) begin
        since_first_q <= WORD_W'(1);
      end else if (since_first_q != '1) begin
        since_first_q <= since_first_q + WORD_W'(1);
      end
    end
  end

  a_first_valid :
  assert property (@(posedge clk) disable iff (rst) out_first |-> out_valid);

  a_last_valid :
  assert property (@(posedge clk) disable iff (rst) out_last |-> out_valid);

  a_first_after_handover :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> out_first == $past(sorted_valid));

  a_handover_between_frames :
  assert property (@(posedge clk) disable iff (rst) sorted_valid |-> !sending);

  // Frames are 66 contiguous words, and a core reset may cut one short
  a_frame_opens :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && out_valid && !out_first |-> $past(
      out_valid
  ) && !$past(
      out_last
  ));

  a_frame_closes :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $past(
      out_valid
  ) && !$past(
      out_last
  ) |-> out_valid && !out_first);

  a_frame_length :
  assert property (@(posedge clk) disable iff (rst) out_valid && !out_first |->
      out_last == (word_count_q == WORD_W'(FRAME_WORDS - 1)));

  a_frame_spacing :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && out_first && $past(
      out_valid
  ) |-> since_first_q == WORD_W'(FRAME_WORDS));

  a_event_done :
  assert property (@(posedge clk) disable iff (rst) event_done == out_last);

endmodule

bind dpf_output dpf_output_chk u_dpf_output_chk (
    .clk(clk),
    .rst(rst),
    .sorted_valid(sorted.valid),
    .sending(sending_q),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last),
    .event_done(stat.event_done)
);
