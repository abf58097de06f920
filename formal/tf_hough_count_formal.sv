// Formal wrapper of dpf_tf_hough_count
module tf_hough_count_formal #(
    parameter int unsigned WIDTH   = 128,
    parameter int unsigned COUNT_W = 11,
    parameter int unsigned TAG_W   = 2
) (
    input logic clk,
    input logic rst,
    input logic in_valid,
    input logic [WIDTH-1:0] in_bits,
    input logic [TAG_W-1:0] in_tag
);

  localparam int unsigned LAT = $clog2((WIDTH + 7) / 8) + 1;

  logic started;
  logic out_valid;
  logic [COUNT_W-1:0] out_count;
  logic [TAG_W-1:0] out_tag;

  dpf_tf_hough_count #(
      .WIDTH  (WIDTH),
      .COUNT_W(COUNT_W),
      .TAG_W  (TAG_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .in_valid(in_valid),
      .in_bits(in_bits),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_count(out_count),
      .out_tag(out_tag)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Reference: the count and tag of every sample, LAT cycles late
  logic [LAT-1:0] valid_q;
  logic [LAT-1:0][COUNT_W-1:0] count_q;
  logic [LAT-1:0][TAG_W-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (rst) valid_q <= '0;
    else valid_q <= {valid_q[LAT-2:0], in_valid};
    count_q <= {count_q[LAT-2:0], COUNT_W'($countones(in_bits))};
    tag_q   <= {tag_q[LAT-2:0], in_tag};
  end

  // Properties
  // The pipeline holds nothing but the last LAT samples, so induction at a depth above LAT needs no invariant.
  always_comb begin
    if (started && !rst) begin
      assert (out_valid == valid_q[LAT-1]);
      if (out_valid) assert (out_count == count_q[LAT-1] && out_tag == tag_q[LAT-1]);
    end
  end

endmodule
