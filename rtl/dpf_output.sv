// Output frame of one event.
// The sorted words and both trailer words are loaded into a frame buffer when the sorter hands an event over, and
// the 66 words leave one per cycle from the next cycle on. The buffer lets the sorter move on to the next event
// while the frame is still being sent, and a hand-over in the cycle of word 65 gives back-to-back frames.
module dpf_output
  import dpf_pkg::*;
(
    input logic clk,
    input logic rst,

    dpf_sorted_if.sink sorted,

    output logic out_valid,
    output logic out_first,
    output logic out_last,
    output logic [63:0] out_data,

    dpf_stat_if.source stat
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned LAST_WORD = FRAME_WORDS - 1;

  logic [FRAME_WORDS-1:0][63:0] frame_q;
  logic sending_q;
  logic [WORD_W-1:0] word_q;

  // Trailer words
  logic [COUNT_W-1:0] lost;
  logic [63:0] trailer;

  always_comb begin
    lost = sorted.causes.drops + sorted.causes.outside + sorted.causes.regz_trunc + sorted.causes.region_trunc +
        sorted.causes.sector_trunc + sorted.causes.pileup + sorted.causes.boundary;
    trailer = '0;
    trailer[TR_ID_LSB+:EVENT_ID_W] = sorted.tag.event_id;
    trailer[TR_BX_LSB+:BX_W] = sorted.tag.bx;
    trailer[TR_EPOCH_LSB+:EPOCH_W] = sorted.tag.epoch;
    trailer[TR_FLAGS_LSB+:LINK_FLAGS_W] = sorted.tag.link_flags;
    trailer[TR_TIMING_LSB] = sorted.tag.timing_err;
    trailer[TR_LOST_LSB+:COUNT_W] = lost;
    trailer[TR_LEARNED_LSB] = sorted.tag.id_learned;
  end

  // Frame buffer
  always_ff @(posedge clk) begin
    if (sorted.valid) begin
      for (int unsigned i = 0; i < N_OUT; i++) begin
        frame_q[i] <= sorted.word[i];
      end
      frame_q[N_OUT] <= trailer;
      frame_q[N_OUT+1] <= sorted.region_counts;
      stat.tag <= sorted.tag;
      stat.causes <= sorted.causes;
    end
  end

  // Word sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      sending_q <= 1'b0;
      word_q <= '0;
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last <= 1'b0;
      out_data <= '0;
      stat.event_done <= 1'b0;
    end else if (sorted.valid) begin
      sending_q <= 1'b1;
      word_q <= WORD_W'(1);
      out_valid <= 1'b1;
      out_first <= 1'b1;
      out_last <= 1'b0;
      out_data <= sorted.word[0];
      stat.event_done <= 1'b0;
    end else if (sending_q) begin
      sending_q <= word_q != WORD_W'(LAST_WORD);
      word_q <= word_q + WORD_W'(1);
      out_valid <= 1'b1;
      out_first <= 1'b0;
      out_last <= word_q == WORD_W'(LAST_WORD);
      out_data <= frame_q[word_q];
      stat.event_done <= word_q == WORD_W'(LAST_WORD);
    end else begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last <= 1'b0;
      out_data <= '0;
      stat.event_done <= 1'b0;
    end
  end

endmodule
