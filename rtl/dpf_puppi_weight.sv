// Turns the pile-up sum of one neutral into alpha, its weight and the weighted pT, ten stages.
// Alpha is the natural log of the sum from a leading-one position and a 128-entry log2 table, then the distance
// from the region median in units of the RMS picks the weight.
module dpf_puppi_weight
  import dpf_pkg::*;
#(
    parameter int unsigned ACC_W = 54
) (
    input logic clk,

    // Stage 0
    input logic [ACC_W-1:0] sum,

    // Stage 3
    input logic signed [15:0] alpha_floor,

    // Stage 4
    input logic signed [15:0] median,

    // Stage 5
    input logic [15:0] inv_rms,

    // Stage 7
    input logic [WEIGHT_ENTRIES-1:0][WEIGHT_W-1:0] weight,

    // Stage 8
    input logic [PT_W-1:0] pt,

    // Stage 9
    input logic [PT_W-1:0] min_wpt,

    output logic [PT_W-1:0] weighted_pt,
    output logic removed
);

  localparam int unsigned LEAD_W = $clog2(ACC_W);
  localparam int unsigned LOG2_W = 12;
  localparam int unsigned L2_W = LEAD_W + 1 + LOG2_W;
  localparam int unsigned LN2_SCALE = 2839;
  localparam int unsigned LN2_SHIFT = 14;
  localparam int unsigned WPT_W = PT_W + 1;

  logic [LEAD_W-1:0] lead;
  logic [ACC_W-1:0] sum_q;
  logic [LEAD_W-1:0] lead_q;
  logic nonzero_q;

  logic [ACC_W-1:0] sum_norm;
  logic [6:0] mant_index_q;
  logic [LEAD_W-1:0] lead_mant_q;
  logic nonzero_mant_q;

  logic signed [LEAD_W:0] log_int;
  logic signed [L2_W-1:0] log2_q;
  logic nonzero_log_q;

  logic signed [L2_W+LN2_SHIFT-1:0] ln_scaled;
  logic signed [15:0] alpha_q;

  logic signed [16:0] diff;
  logic [15:0] diff_q;
  logic positive_q;

  logic [31:0] scaled;
  logic [15:0] scaled_q;
  logic positive_scaled_q;

  logic [7:0] index_q;
  logic positive_index_q;

  logic [WEIGHT_W-1:0] weight_q;

  logic [WPT_W+WEIGHT_W-1:0] product;
  logic [WPT_W-1:0] wpt_q;

  // Leading one
  always_comb begin
    lead = '0;
    for (int i = 0; i < ACC_W; i++) begin
      if (sum[i]) lead = LEAD_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    sum_q <= sum;
    lead_q <= lead;
    nonzero_q <= |sum;
  end

  // Seven bits below the leading one
  assign sum_norm = sum_q << (LEAD_W'(ACC_W - 1) - lead_q);

  always_ff @(posedge clk) begin
    mant_index_q <= 7'(sum_norm >> (ACC_W - 8));
    lead_mant_q <= lead_q;
    nonzero_mant_q <= nonzero_q;
  end

  // Log2 with 12 fraction bits, exact because every table entry is below 4096
  assign log_int = $signed({1'b0, lead_mant_q}) - (LEAD_W + 1)'(16);

  always_ff @(posedge clk) begin
    log2_q <= {log_int, dpf_tables_pkg::LOG2_TABLE[mant_index_q]};
    nonzero_log_q <= nonzero_mant_q;
  end

  // Natural log with 10 fraction bits
  assign ln_scaled = log2_q * $signed((LN2_SHIFT + 1)'(LN2_SCALE));

  always_ff @(posedge clk) begin
    alpha_q <= nonzero_log_q ? 16'(ln_scaled >>> LN2_SHIFT) : alpha_floor;
  end

  // Distance from the median
  assign diff = alpha_q - median;

  always_ff @(posedge clk) begin
    positive_q <= diff > 0;
    diff_q <= diff[15:0];
  end

  // Scale by the inverse RMS
  assign scaled = diff_q * inv_rms;

  always_ff @(posedge clk) begin
    scaled_q <= 16'(scaled >> 16);
    positive_scaled_q <= positive_q;
  end

  // Table index
  always_ff @(posedge clk) begin
    index_q <= scaled_q > 16'd255 ? 8'd255 : scaled_q[7:0];
    positive_index_q <= positive_scaled_q;
  end

  // Weight
  always_ff @(posedge clk) begin
    weight_q <= positive_index_q ? weight[index_q] : '0;
  end

  // Weighted pT
  assign product = pt * weight_q;

  always_ff @(posedge clk) begin
    wpt_q <= WPT_W'(product >> 8);
  end

  // Removal and saturation
  always_ff @(posedge clk) begin
    removed <= wpt_q == '0 || wpt_q < {1'b0, min_wpt};
    weighted_pt <= wpt_q[PT_W] ? '1 : wpt_q[PT_W-1:0];
  end

endmodule
