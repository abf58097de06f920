// Output FIFO, count queue and frame checks of dpf_calo_out_lane
module dpf_calo_output_chk
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter logic [HDR_TYPE_W-1:0] TYPE = TYPE_HAD
) (
    input logic clk,
    input logic rst,

    input logic word_valid,
    input logic [63:0] word,
    input logic done,
    input logic [HDR_COUNT_W-1:0] count,

    input logic write_enable,
    input logic read_enable,
    input logic [$clog2(OUT_FIFO_DEPTH)-1:0] write_ptr,
    input logic [$clog2(OUT_FIFO_DEPTH)-1:0] read_ptr,

    input logic frame_start,
    input logic out_valid,
    input logic out_eoe,
    input logic [63:0] out_data
);

  localparam int unsigned OCCUPANCY_W = $clog2(OUT_FIFO_DEPTH + 2);
  localparam int unsigned QUEUE_ENTRIES = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_ENTRIES + 2);
  localparam int unsigned SHADOW_W = $clog2(OUT_FIFO_DEPTH);

  // FIFO occupancy from the enables
  logic [OCCUPANCY_W-1:0] occupancy_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OCCUPANCY_W'(write_enable) - OCCUPANCY_W'(read_enable);
    end
  end

  a_write_is_word :
  assert property (@(posedge clk) disable iff (rst) write_enable == word_valid);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (rst) write_enable && !read_enable |->
                   occupancy_q < OCCUPANCY_W'(OUT_FIFO_DEPTH));

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (rst) read_enable |-> occupancy_q != '0);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) occupancy_q <= OCCUPANCY_W'(OUT_FIFO_DEPTH));

  a_fifo_no_collision :
  assert property (@(posedge clk) disable iff (rst) write_enable && read_enable |-> write_ptr != read_ptr);

  // Words of the open event and the events waiting for their frame
  logic [31:0] words_q;
  logic [QUEUE_W-1:0] queued_q;
  logic [31:0] queue_words_q[QUEUE_ENTRIES];
  logic [$clog2(QUEUE_ENTRIES)-1:0] queue_in_q;
  logic [$clog2(QUEUE_ENTRIES)-1:0] queue_out_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      words_q <= 0;
      queued_q <= '0;
      queue_in_q <= '0;
      queue_out_q <= '0;
    end else begin
      words_q  <= done ? 32'(word_valid) : words_q + 32'(word_valid);
      queued_q <= queued_q + QUEUE_W'(done) - QUEUE_W'(frame_start);
      if (done) queue_in_q <= queue_in_q + 1'b1;
      if (frame_start) queue_out_q <= queue_out_q + 1'b1;
    end
    if (done) queue_words_q[queue_in_q] <= words_q;
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) queued_q <= QUEUE_W'(QUEUE_ENTRIES));

  a_queue_entry_at_frame :
  assert property (@(posedge clk) disable iff (rst) frame_start |-> queued_q != '0);

  a_queue_count :
  assert property (@(posedge clk) disable iff (rst) frame_start && queued_q != '0 |->
                   32'(count) == queue_words_q[queue_out_q]);

  a_words_in_fifo :
  assert property (@(posedge clk) disable iff (rst) frame_start |-> occupancy_q >= OCCUPANCY_W'(count));

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) done |-> words_q < 2 ** HDR_COUNT_W);

  // Frame position
  logic in_frame_q;
  logic header;
  logic [HDR_COUNT_W-1:0] header_count;
  logic [HDR_COUNT_W-1:0] left_q;

  assign header = out_valid && !in_frame_q;
  assign header_count = out_data[HDR_COUNT_LSB+:HDR_COUNT_W];

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame_q <= 1'b0;
      left_q <= '0;
    end else if (out_valid) begin
      in_frame_q <= !out_eoe;
      left_q <= header ? header_count : left_q - 1'b1;
    end
  end

  a_header_after_start :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> header == $past(frame_start));

  a_header_type :
  assert property (@(posedge clk) disable iff (rst) header |-> out_data[HDR_TYPE_LSB+:HDR_TYPE_W] == TYPE);

  a_header_reserved :
  assert property (@(posedge clk) disable iff (rst) header |-> out_data[HDR_BX_LSB-1:OH_TIMING+1] == '0);

  a_header_count :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && header |-> header_count == $past(count));

  a_frame_contiguous :
  assert property (@(posedge clk) disable iff (rst) in_frame_q |-> out_valid);

  a_no_extra_word :
  assert property (@(posedge clk) disable iff (rst) out_valid && !header |-> left_q != '0);

  a_eoe_on_last :
  assert property (@(posedge clk) disable iff (rst) out_valid |->
                   out_eoe == (header ? header_count == '0 : left_q == HDR_COUNT_W'(1)));

  a_eoe_valid :
  assert property (@(posedge clk) disable iff (rst) out_eoe |-> out_valid);

  a_quiet_between :
  assert property (@(posedge clk) disable iff (rst) !out_valid |-> out_data == '0);

  // Shadow of the FIFO
  // Every written word is kept until a payload word leaves the link, which must be the oldest one, so words leave in
  // the order written and none is lost or repeated.
  logic [63:0] shadow_q[OUT_FIFO_DEPTH];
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
      shadow_q[shadow_in_q] <= word;
    end
  end

  a_word_order :
  assert property (@(posedge clk) disable iff (rst) leaving |->
                   shadow_count_q != '0 && out_data == shadow_q[shadow_out_q]);

  a_shadow_bound :
  assert property (@(posedge clk) disable iff (rst) shadow_count_q <= OCCUPANCY_W'(OUT_FIFO_DEPTH));

endmodule

bind dpf_calo_out_lane dpf_calo_output_chk #(
    .TYPE(TYPE)
) u_output_chk (
    .clk(clk),
    .rst(rst),
    .word_valid(word_valid),
    .word(word),
    .done(done),
    .count(count),
    .write_enable(write_enable),
    .read_enable(read_enable),
    .write_ptr(write_ptr_q),
    .read_ptr(read_ptr_q),
    .frame_start(frame_start),
    .out_valid(out_valid),
    .out_eoe(out_eoe),
    .out_data(out_data)
);
