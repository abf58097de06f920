// Hough fill terms of one layer's stub, one stub per cycle in four stages.
// We form the bending term g and the column-to-column phi shift u with one multiply each, then the track line's
// row at every column edge from shifts and adds of u, and last the rows and the bend window of every column.
// Edge rows are clamped to -2 to N_PHI, which keeps the minimum of two edges and whether they differ wherever
// either row can be filled.
module dpf_tf_hough_stub
  import dpf_tf_pkg::*;
#(
    parameter  int unsigned N_QPT = 16,
    parameter  int unsigned N_PHI = 32,
    localparam int unsigned ROW_W = $clog2(N_PHI)
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input logic [STUB_ID_W-1:0] in_id,
    input logic [STUB_R_W-1:0] in_r,
    input logic [STUB_PHI_W-1:0] in_phi,
    input logic [STUB_BEND_W-1:0] in_bend,

    input logic [15:0] kr,
    input logic [STUB_R_W-1:0] r_t,
    input logic [15:0] x_step,
    input dpf_tf_window_t [BEND_ENTRIES-1:0] window,

    output logic [N_QPT-1:0] fill_low,
    output logic [N_QPT-1:0] fill_high,
    output logic [N_QPT-1:0][ROW_W-1:0] fill_row,
    output logic [STUB_ID_W-1:0] fill_id
);

  localparam int HALF = int'(N_QPT / 2);
  localparam int unsigned EDGE_W = 23;
  localparam int unsigned ROW_SHIFT = 18 - ROW_W;
  localparam int unsigned CLAMP_W = ROW_W + 2;
  localparam int unsigned DIGITS = 6;
  localparam logic signed [EDGE_W-ROW_SHIFT-1:0] WIDE_BELOW = -2;
  localparam logic signed [EDGE_W-ROW_SHIFT-1:0] WIDE_ABOVE = (EDGE_W - ROW_SHIFT)'(N_PHI);
  localparam logic signed [CLAMP_W-1:0] BELOW = -2;
  localparam logic signed [CLAMP_W-1:0] ABOVE = CLAMP_W'(N_PHI);
  localparam logic signed [CLAMP_W-1:0] LAST_ROW = CLAMP_W'(N_PHI - 1);

  // Digit of the non-adjacent form of a constant, -1, 0 or 1
  function automatic int naf_digit(input int value, input int position);
    int rest;
    int digit;
    rest  = value;
    digit = 0;
    for (int b = 0; b <= position; b++) begin
      digit = (rest % 2 != 0) ? 2 - ((rest % 4 + 4) % 4) : 0;
      rest  = (rest - digit) / 2;
    end
    return digit;
  endfunction

  function automatic logic signed [15:0] sat16(input logic signed [23:0] value);
    if (value > 24'sd32767) return 16'sh7FFF;
    if (value < -24'sd32768) return -16'sh8000;
    return value[15:0];
  endfunction

  // Stage 1: bending term
  logic valid_1;
  logic [STUB_ID_W-1:0] id_1;
  logic [STUB_PHI_W-1:0] phi_1;
  logic [STUB_BEND_W-1:0] bend_1;
  logic signed [15:0] g_1;
  logic signed [STUB_R_W:0] distance;
  logic signed [30:0] g_product;

  assign distance  = $signed({1'b0, in_r}) - $signed({1'b0, r_t});
  assign g_product = $signed({1'b0, kr}) * distance;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
    end
    id_1   <= in_id;
    phi_1  <= in_phi;
    bend_1 <= in_bend;
    g_1    <= sat16(24'(g_product >>> G_SHIFT));
  end

  // Stage 2: phi shift per column and the line's base
  logic valid_2;
  logic [STUB_ID_W-1:0] id_2;
  logic [STUB_BEND_W-1:0] bend_2;
  logic signed [15:0] u_2;
  logic [17:0] base_2;
  logic signed [33:0] u_product;

  assign u_product = g_1 * $signed({1'b0, x_step});

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
    id_2   <= id_1;
    bend_2 <= bend_1;
    u_2    <= sat16(24'(u_product >>> U_SHIFT));
    base_2 <= {~phi_1[STUB_PHI_W-1], phi_1[STUB_PHI_W-2:0], 4'b0};
  end

  // Stage 3: edge rows and bend window
  logic valid_3;
  logic [STUB_ID_W-1:0] id_3;
  dpf_tf_window_t window_3;
  logic signed [CLAMP_W-1:0] edge_row_3[N_QPT+1];

  for (genvar e = 0; e <= N_QPT; e++) begin : g_edge
    localparam int MULTIPLE = e - HALF;
    logic signed [EDGE_W-1:0] position;
    logic signed [EDGE_W-ROW_SHIFT-1:0] row;

    always_comb begin
      position = $signed({5'b0, base_2});
      for (int b = 0; b < DIGITS; b++) begin
        if (naf_digit(MULTIPLE, b) > 0) begin
          position = position + (EDGE_W'(u_2) <<< b);
        end else if (naf_digit(MULTIPLE, b) < 0) begin
          position = position - (EDGE_W'(u_2) <<< b);
        end
      end
      row = position[EDGE_W-1:ROW_SHIFT];
    end

    always_ff @(posedge clk) begin
      if (row < WIDE_BELOW) begin
        edge_row_3[e] <= BELOW;
      end else if (row > WIDE_ABOVE) begin
        edge_row_3[e] <= ABOVE;
      end else begin
        edge_row_3[e] <= row[CLAMP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2;
    end
    id_3 <= id_2;
    window_3 <= window[{~bend_2[STUB_BEND_W-1], bend_2[STUB_BEND_W-2:0]}];
  end

  // Stage 4: rows of every column
  for (genvar c = 0; c < N_QPT; c++) begin : g_column
    logic signed [CLAMP_W-1:0] low;
    // Only the sign bits of the differences are used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [5:0] past_first;
    logic [5:0] before_last;
    /* verilator lint_on UNUSEDSIGNAL */
    logic taken;

    // The window test takes two subtractions, because a plain compare of the first or last column with a
    // constant is constant at the array's edges and lint flags it.
    assign low = (edge_row_3[c] < edge_row_3[c+1]) ? edge_row_3[c] : edge_row_3[c+1];
    assign past_first = 6'(c) - {1'b0, window_3.first};
    assign before_last = {1'b0, window_3.last} - 6'(c);
    assign taken = valid_3 && !past_first[5] && !before_last[5];

    always_ff @(posedge clk) begin
      if (rst) begin
        fill_low[c]  <= 1'b0;
        fill_high[c] <= 1'b0;
      end else begin
        fill_low[c]  <= taken && low >= 0 && low <= LAST_ROW;
        fill_high[c] <= taken && edge_row_3[c] != edge_row_3[c+1] && low >= -1 && low < LAST_ROW;
      end
      fill_row[c] <= low[ROW_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    fill_id <= id_3;
  end

endmodule
