// Pipelined population count of a wide bit vector.
// Bytes are counted in the first stage and then summed in pairs, one adder level per stage, so the count of the
// bits sampled with in_valid leaves LAT cycles later with out_valid and the tag sampled with them.
module dpf_tf_hough_count #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned COUNT_W = $clog2(WIDTH + 1),
    parameter int unsigned TAG_W = 1,
    localparam int unsigned CHUNKS = (WIDTH + 7) / 8,
    localparam int unsigned LEVELS = $clog2(CHUNKS),
    localparam int unsigned LAT = LEVELS + 1
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input logic [WIDTH-1:0] in_bits,
    input logic [TAG_W-1:0] in_tag,

    output logic out_valid,
    output logic [COUNT_W-1:0] out_count,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned PADDED = 8 * CHUNKS;

  if (COUNT_W < $clog2(WIDTH + 1)) begin : gen_width_check
    $error("dpf_tf_hough_count: COUNT_W is too narrow for WIDTH");
  end

  logic [PADDED-1:0] padded;
  logic [LAT-1:0] valid_q;
  logic [TAG_W-1:0] tag_q[LAT];

  assign padded = PADDED'(in_bits);

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
    end else begin
      valid_q <= LAT'({valid_q, in_valid});
    end
    tag_q[0] <= in_tag;
    for (int unsigned k = 1; k < LAT; k++) begin
      tag_q[k] <= tag_q[k-1];
    end
  end

  // Byte counts, then one adder level per stage
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int unsigned OUTPUTS = (CHUNKS + (1 << l) - 1) >> l;
    logic [COUNT_W-1:0] sum_q[OUTPUTS];

    if (l == 0) begin : g_bytes
      always_ff @(posedge clk) begin
        if (rst) begin
          sum_q <= '{default: '0};
        end else begin
          for (int unsigned k = 0; k < OUTPUTS; k++) begin
            sum_q[k] <= COUNT_W'($countones(padded[8*k+:8]));
          end
        end
      end
    end else begin : g_pairs
      localparam int unsigned INPUTS = (CHUNKS + (1 << (l - 1)) - 1) >> (l - 1);

      always_ff @(posedge clk) begin
        if (rst) begin
          sum_q <= '{default: '0};
        end else begin
          for (int unsigned k = 0; k < OUTPUTS; k++) begin
            if (2 * k + 1 < INPUTS) begin
              sum_q[k] <= g_level[l-1].sum_q[2*k] + g_level[l-1].sum_q[2*k+1];
            end else begin
              sum_q[k] <= g_level[l-1].sum_q[2*k];
            end
          end
        end
      end
    end
  end

  assign out_valid = valid_q[LAT-1];
  assign out_count = g_level[LEVELS].sum_q[0];
  assign out_tag   = tag_q[LAT-1];

endmodule
