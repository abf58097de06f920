// HT and MHT of the kept jets, ET and MET of the core towers.
// The core towers are summed per column as the rows arrive. When slot 32 of an event enters, we take a copy of the
// column sums and run them through one pair of multipliers, one column per cycle, while the next event accumulates.
// The HT jets are multiplied and added as the finder sends them, and the totals close on the finder's event end.
module dpf_calo_sums
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
  import dpf_calo_tables_pkg::*;
#(
    parameter int unsigned N_CORE = 8
) (
    input logic clk,
    input logic rst,

    dpf_calo_cfg_if.sink cfg,

    input logic row_valid,
    input logic row_live,
    input logic row_bank,
    input logic [ROW_SLOT_W-1:0] row_slot,
    input logic [N_CORE-1:0][TOTAL_W-1:0] row_total,
    input logic [N_CORE-1:0] row_sat,

    input logic jet_valid,
    input logic jet_kept,
    input logic [63:0] jet_word,
    input logic [ETA_BIN_W-1:0] jet_bin,
    input logic [RING_W-1:0] jet_ring,
    input logic jet_bank,
    input logic event_end,

    output logic ht_valid,
    output logic [63:0] ht_word,
    output logic [63:0] et_word
);

  localparam int unsigned COLUMN_W = $clog2(N_CORE);
  localparam int unsigned ET_SUM_W = SCALAR_W + 1;
  localparam int unsigned HT_SUM_W = PT_W + JET_COUNT_W;
  localparam int unsigned PRODUCT_W = COLUMN_SUM_W + 1 + TRIG_W;
  localparam int unsigned VECTOR_SUM_W = PRODUCT_W + JET_COUNT_W + 1;
  localparam int unsigned HT_SHIFT = TRIG_SHIFT + 1;
  localparam int unsigned MET_SHIFT = TRIG_SHIFT;
  localparam int unsigned ROUNDED_W = VECTOR_SUM_W - MET_SHIFT;
  localparam logic [ROW_SLOT_W-1:0] END_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);
  localparam logic [SCALAR_W-1:0] SCALAR_MAX = '1;
  localparam logic signed [ROUNDED_W-1:0] VECTOR_MAX = ROUNDED_W'((1 << (VECTOR_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] VECTOR_MIN = -ROUNDED_W'(1 << (VECTOR_W - 1));

  // -round(x / 2^n) = (2^(n-1) - 1 - x) >> n, so rounding and negation take one subtract
  function automatic logic signed [ROUNDED_W-1:0] negated_round(input logic signed [VECTOR_SUM_W-1:0] sum,
                                                                input int unsigned places);
    logic signed [VECTOR_SUM_W-1:0] offset;
    offset = VECTOR_SUM_W'((1 << (places - 1)) - 1) - sum;
    return ROUNDED_W'(offset >>> places);
  endfunction

  function automatic logic [VECTOR_W-1:0] sat20(input logic signed [ROUNDED_W-1:0] value);
    if (value > VECTOR_MAX) return VECTOR_W'(VECTOR_MAX);
    if (value < VECTOR_MIN) return VECTOR_W'(VECTOR_MIN);
    return VECTOR_W'(value);
  endfunction

  function automatic logic [63:0] sums_word(input logic [SCALAR_W-1:0] scalar, input logic [VECTOR_W-1:0] x,
                                            input logic [VECTOR_W-1:0] y, input logic flag);
    logic [63:0] fields;
    fields = '0;
    fields[SCALAR_W-1:0] = scalar;
    fields[SUMS_X_LSB+:VECTOR_W] = x;
    fields[SUMS_Y_LSB+:VECTOR_W] = y;
    fields[SUMS_FLAG] = flag;
    return fields;
  endfunction

  // Column sums of the event's rows
  logic [N_CORE-1:0][COLUMN_SUM_W-1:0] column_sum_q;
  logic column_sat_q;
  logic first_row;

  assign first_row = row_slot == '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      column_sum_q <= '0;
      column_sat_q <= 1'b0;
    end else if (row_valid && (row_live || first_row)) begin
      for (int unsigned j = 0; j < N_CORE; j++) begin
        column_sum_q[j] <= (first_row ? '0 : column_sum_q[j]) + (row_live ? COLUMN_SUM_W'(row_total[j]) : '0);
      end
      column_sat_q <= (!first_row && column_sat_q) || (row_live && |row_sat);
    end
  end

  // Event copy, read one column per cycle
  logic [N_CORE-1:0][COLUMN_SUM_W-1:0] event_sum_q;
  logic event_sat_q;
  logic event_bank_q;
  logic met_run_q;
  logic [COLUMN_W-1:0] met_column_q;
  logic met_last;

  assign met_last = met_column_q == COLUMN_W'(N_CORE - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      met_run_q <= 1'b0;
      met_column_q <= '0;
    end else if (row_valid && row_slot == END_SLOT) begin
      met_run_q <= 1'b1;
      met_column_q <= '0;
    end else if (met_run_q) begin
      met_run_q <= !met_last;
      met_column_q <= met_column_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid && row_slot == END_SLOT) begin
      event_sum_q  <= column_sum_q;
      event_sat_q  <= column_sat_q;
      event_bank_q <= row_bank;
    end
  end

  // Column value and its cos and sin
  logic [RING_W-1:0] met_ring;
  logic [3:0] met_step_q;
  logic met_first_q;
  logic signed [COLUMN_SUM_W:0] met_value_q;
  logic signed [TRIG_W-1:0] met_cos_q;
  logic signed [TRIG_W-1:0] met_sin_q;

  assign met_ring = cfg.bank[event_bank_q].sector_tower + RING_W'(met_column_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      met_step_q <= '0;
    end else begin
      met_step_q <= {met_step_q[2:0], met_run_q && met_last};
    end
  end

  always_ff @(posedge clk) begin
    met_first_q <= met_column_q == '0;
    met_value_q <= {1'b0, event_sum_q[met_column_q]};
    met_cos_q   <= COS[met_ring];
    met_sin_q   <= SIN[met_ring];
  end

  // Products
  logic met_first2_q;
  logic [COLUMN_SUM_W-1:0] met_value2_q;
  logic signed [PRODUCT_W-1:0] met_x_product_q;
  logic signed [PRODUCT_W-1:0] met_y_product_q;

  always_ff @(posedge clk) begin
    met_first2_q <= met_first_q;
    met_value2_q <= COLUMN_SUM_W'(met_value_q);
    met_x_product_q <= met_value_q * met_cos_q;
    met_y_product_q <= met_value_q * met_sin_q;
  end

  // Accumulation over the columns
  logic [ET_SUM_W-1:0] et_sum_q;
  logic signed [VECTOR_SUM_W-1:0] met_x_sum_q;
  logic signed [VECTOR_SUM_W-1:0] met_y_sum_q;

  always_ff @(posedge clk) begin
    et_sum_q <= (met_first2_q ? '0 : et_sum_q) + ET_SUM_W'(met_value2_q);
    met_x_sum_q <= (met_first2_q ? '0 : met_x_sum_q) + VECTOR_SUM_W'(met_x_product_q);
    met_y_sum_q <= (met_first2_q ? '0 : met_y_sum_q) + VECTOR_SUM_W'(met_y_product_q);
  end

  // Rounding and saturation
  logic [SCALAR_W-1:0] et_q;
  logic signed [ROUNDED_W-1:0] met_x_q;
  logic signed [ROUNDED_W-1:0] met_y_q;

  always_ff @(posedge clk) begin
    if (met_step_q[2]) begin
      et_q <= (et_sum_q > ET_SUM_W'(SCALAR_MAX)) ? SCALAR_MAX : SCALAR_W'(et_sum_q);
      met_x_q <= negated_round(met_x_sum_q, MET_SHIFT);
      met_y_q <= negated_round(met_y_sum_q, MET_SHIFT);
    end
    if (met_step_q[3]) begin
      et_word <= sums_word(et_q, sat20(met_x_q), sat20(met_y_q), event_sat_q);
    end
  end

  // HT jets with their cos and sin
  logic ht_take_q;
  logic ht_end_q;
  logic signed [PT_W:0] ht_pt_q;
  logic ht_sat_q;
  logic signed [TRIG_W-1:0] ht_cos_q;
  logic signed [TRIG_W-1:0] ht_sin_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      ht_take_q <= 1'b0;
      ht_end_q  <= 1'b0;
    end else begin
      ht_take_q <= jet_valid && jet_kept && jet_word[OBJ_PT_LSB+:PT_W] >= cfg.bank[jet_bank].ht_min &&
          5'(jet_bin) <= cfg.bank[jet_bank].ht_eta_max;
      ht_end_q <= event_end;
    end
  end

  always_ff @(posedge clk) begin
    ht_pt_q  <= {1'b0, jet_word[OBJ_PT_LSB+:PT_W]};
    ht_sat_q <= jet_word[OBJ_QUAL_LSB+Q_SATURATED];
    ht_cos_q <= COS[jet_ring];
    ht_sin_q <= SIN[jet_ring];
  end

  logic ht_take2_q;
  logic ht_end2_q;
  logic [PT_W-1:0] ht_pt2_q;
  logic ht_sat2_q;
  logic signed [PRODUCT_W-1:0] mht_x_product_q;
  logic signed [PRODUCT_W-1:0] mht_y_product_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      ht_take2_q <= 1'b0;
      ht_end2_q  <= 1'b0;
    end else begin
      ht_take2_q <= ht_take_q;
      ht_end2_q  <= ht_end_q;
    end
  end

  always_ff @(posedge clk) begin
    ht_pt2_q <= PT_W'(ht_pt_q);
    ht_sat2_q <= ht_sat_q;
    mht_x_product_q <= ht_pt_q * ht_cos_q;
    mht_y_product_q <= ht_pt_q * ht_sin_q;
  end

  // Event totals, closed on the event end
  logic [HT_SUM_W-1:0] ht_sum_q;
  logic signed [VECTOR_SUM_W-1:0] mht_x_sum_q;
  logic signed [VECTOR_SUM_W-1:0] mht_y_sum_q;
  logic ht_flag_q;
  logic [HT_SUM_W-1:0] ht_final_q;
  logic signed [VECTOR_SUM_W-1:0] mht_x_final_q;
  logic signed [VECTOR_SUM_W-1:0] mht_y_final_q;
  logic ht_flag_final_q;
  logic [1:0] ht_step_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      ht_sum_q <= '0;
      mht_x_sum_q <= '0;
      mht_y_sum_q <= '0;
      ht_flag_q <= 1'b0;
      ht_step_q <= '0;
    end else begin
      if (ht_end2_q) begin
        ht_sum_q <= '0;
        mht_x_sum_q <= '0;
        mht_y_sum_q <= '0;
        ht_flag_q <= 1'b0;
      end else if (ht_take2_q) begin
        ht_sum_q <= ht_sum_q + HT_SUM_W'(ht_pt2_q);
        mht_x_sum_q <= mht_x_sum_q + VECTOR_SUM_W'(mht_x_product_q);
        mht_y_sum_q <= mht_y_sum_q + VECTOR_SUM_W'(mht_y_product_q);
        ht_flag_q <= ht_flag_q || ht_sat2_q;
      end
      ht_step_q <= {ht_step_q[0], ht_end2_q};
    end
  end

  always_ff @(posedge clk) begin
    if (ht_end2_q) begin
      ht_final_q <= ht_sum_q;
      mht_x_final_q <= mht_x_sum_q;
      mht_y_final_q <= mht_y_sum_q;
      ht_flag_final_q <= ht_flag_q;
    end
  end

  // Rounding and saturation
  logic [HT_SUM_W-1:0] ht_half_q;
  logic signed [ROUNDED_W-1:0] mht_x_q;
  logic signed [ROUNDED_W-1:0] mht_y_q;
  logic [SCALAR_W-1:0] ht_scalar;

  assign ht_scalar = (ht_half_q > HT_SUM_W'(SCALAR_MAX)) ? SCALAR_MAX : SCALAR_W'(ht_half_q);

  always_ff @(posedge clk) begin
    if (ht_step_q[0]) begin
      ht_half_q <= HT_SUM_W'((ht_final_q + 1'b1) >> 1);
      mht_x_q   <= negated_round(mht_x_final_q, HT_SHIFT);
      mht_y_q   <= negated_round(mht_y_final_q, HT_SHIFT);
    end
    if (ht_step_q[1]) begin
      ht_word <= sums_word(ht_scalar, sat20(mht_x_q), sat20(mht_y_q), ht_flag_final_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ht_valid <= 1'b0;
    end else begin
      ht_valid <= ht_step_q[1];
    end
  end

endmodule
