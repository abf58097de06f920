// Grid towers of each event, one row slot every two cycles.
// The registered lanes get the event bank's mask and thresholds, and the towers of word 0 of a row wait for word 1,
// so slot s leaves complete in S + 20 + 2s. Slot 32 has no lane words and is made up two cycles after slot 31, and
// the event's tower counts follow it by one cycle.
module dpf_calo_towers
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA  = 32,
    parameter int unsigned N_CORE = 8
) (
    input logic clk,
    input logic rst,

    dpf_lane_if.sink lanes,
    dpf_calo_cfg_if.sink cfg,
    dpf_calo_row_if.source rows
);

  localparam int unsigned COLUMNS = N_CORE + 2 * HALO;
  localparam int unsigned WORD_TOWERS = CALO_LINKS * TOWERS_PER_WORD;
  localparam int unsigned TOWER_BITS = 2 * ET_W;
  localparam int unsigned DATA_W = TOWERS_PER_WORD * TOWER_BITS;
  localparam int unsigned POP_W = $clog2(WORD_TOWERS + 1);
  localparam logic [ROW_SLOT_W-1:0] GAP_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);
  localparam logic [5:0] LAST_INDEX = 6'(MAX_LINK_OBJ - 1);

  if (N_ETA < 16 || N_ETA > MAX_ETA || N_ETA % 2 != 0) begin : gen_eta_check
    $error("dpf_calo_towers: N_ETA must be even, from 16 to %0d", MAX_ETA);
  end
  if (N_CORE != 4 && N_CORE != MAX_CORE) begin : gen_core_check
    $error("dpf_calo_towers: N_CORE must be 4 or %0d", MAX_CORE);
  end

  // Grid column of tower s of word w on link l
  function automatic int unsigned word_column(input int unsigned link, input int unsigned w, input int unsigned s);
    return TOWERS_PER_WORD * (2 * link + w) + s;
  endfunction

  // Lane capture
  logic lane_active_q;
  logic parity_q;
  logic in_valid_q;
  logic [5:0] in_index_q;
  logic in_bank_q;
  logic in_parity_q;
  logic [CALO_LINKS-1:0][DATA_W-1:0] in_data_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      lane_active_q <= 1'b0;
      parity_q <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      lane_active_q <= (lanes.first || lane_active_q) && !lanes.last;
      in_valid_q <= lanes.first || lane_active_q;
      if (lanes.first) begin
        parity_q <= !parity_q;
      end
    end
  end

  // Undelivered words read as zero towers
  always_ff @(posedge clk) begin
    in_index_q  <= lanes.index;
    in_bank_q   <= lanes.bank;
    in_parity_q <= lanes.first ? !parity_q : parity_q;
    for (int unsigned l = 0; l < CALO_LINKS; l++) begin
      in_data_q[l] <= lanes.valid[l] ? lanes.word[l][DATA_W-1:0] : '0;
    end
  end

  // Mask and thresholds
  logic [4:0] row_index;
  logic word_half;
  logic grid_row;
  logic [MAX_COLUMNS-1:0] mask_row;
  logic [ET_W-1:0] ecal_thr;
  logic [ET_W-1:0] hcal_thr;
  dpf_calo_tower_t [CALO_LINKS-1:0][TOWERS_PER_WORD-1:0] tower;
  logic [WORD_TOWERS-1:0] masked;
  logic [WORD_TOWERS-1:0] saturated;

  assign row_index = in_index_q[5:1];
  assign word_half = in_index_q[0];
  assign grid_row  = 32'(row_index) < N_ETA;
  assign mask_row  = cfg.bank[in_bank_q].mask[row_index];
  assign ecal_thr  = cfg.bank[in_bank_q].ecal_thr;
  assign hcal_thr  = cfg.bank[in_bank_q].hcal_thr;

  always_comb begin
    for (int unsigned l = 0; l < CALO_LINKS; l++) begin
      for (int unsigned s = 0; s < TOWERS_PER_WORD; s++) begin
        int unsigned column_low;
        int unsigned column_high;
        logic in_grid;
        logic mask_bit;
        logic [ET_W-1:0] ecal_in;
        logic [ET_W-1:0] hcal_in;

        column_low = word_column(l, 0, s);
        column_high = word_column(l, 1, s);
        in_grid = grid_row && (word_half ? column_high < COLUMNS : column_low < COLUMNS);
        mask_bit = 1'b0;
        if (word_half && column_high < MAX_COLUMNS) begin
          mask_bit = mask_row[column_high];
        end else if (!word_half && column_low < MAX_COLUMNS) begin
          mask_bit = mask_row[column_low];
        end
        ecal_in = in_data_q[l][TOWER_BITS*s+:ET_W];
        hcal_in = in_data_q[l][TOWER_BITS*s+ET_W+:ET_W];

        tower[l][s] = '0;
        if (in_grid && !mask_bit) begin
          tower[l][s].ecal  = (ecal_in >= ecal_thr) ? ecal_in : '0;
          tower[l][s].hcal  = (hcal_in >= hcal_thr) ? hcal_in : '0;
          tower[l][s].sat_e = ecal_in == ET_SATURATED;
          tower[l][s].sat_h = hcal_in == ET_SATURATED;
        end
        masked[TOWERS_PER_WORD*l+s] = in_grid && mask_bit;
        saturated[TOWERS_PER_WORD*l+s] = tower[l][s].sat_e || tower[l][s].sat_h;
      end
    end
  end

  // Row assembly
  // Word 0 towers wait here for word 1, so the row register changes only when a slot is complete.
  dpf_calo_tower_t [CALO_LINKS-1:0][TOWERS_PER_WORD-1:0] half_q;
  dpf_calo_row_t row_q;
  logic row_valid_q;
  logic [1:0] gap_q;
  logic row_done;

  assign row_done = in_valid_q && word_half;

  always_ff @(posedge clk) begin
    if (in_valid_q && !word_half) begin
      half_q <= tower;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      row_valid_q <= 1'b0;
      gap_q <= '0;
    end else begin
      row_valid_q <= row_done || gap_q[1];
      gap_q <= {gap_q[0], in_valid_q && in_index_q == LAST_INDEX};
    end
  end

  always_ff @(posedge clk) begin
    if (row_done) begin
      row_q.live   <= grid_row;
      row_q.parity <= in_parity_q;
      row_q.bank   <= in_bank_q;
      row_q.slot   <= ROW_SLOT_W'(row_index);
      for (int unsigned l = 0; l < CALO_LINKS; l++) begin
        for (int unsigned s = 0; s < TOWERS_PER_WORD; s++) begin
          if (word_column(l, 0, s) < MAX_COLUMNS) begin
            row_q.towers[word_column(l, 0, s)] <= half_q[l][s];
          end
          if (word_column(l, 1, s) < MAX_COLUMNS) begin
            row_q.towers[word_column(l, 1, s)] <= tower[l][s];
          end
        end
      end
    end else if (gap_q[1]) begin
      row_q.live   <= 1'b0;
      row_q.slot   <= GAP_SLOT;
      row_q.towers <= '0;
    end
  end

  assign rows.valid = row_valid_q;
  assign rows.row   = row_q;

  // Tower counts
  logic count_valid_q;
  logic count_first_q;
  logic count_last_q;
  logic [WORD_TOWERS-1:0] masked_q;
  logic [WORD_TOWERS-1:0] saturated_q;
  logic [TOWER_COUNT_W-1:0] masked_sum_q;
  logic [TOWER_COUNT_W-1:0] saturated_sum_q;
  logic [TOWER_COUNT_W-1:0] masked_next;
  logic [TOWER_COUNT_W-1:0] saturated_next;
  logic [TOWER_COUNT_W-1:0] masked_total_q;
  logic [TOWER_COUNT_W-1:0] saturated_total_q;
  logic counts_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= in_valid_q;
    end
    count_first_q <= in_index_q == '0;
    count_last_q  <= in_index_q == LAST_INDEX;
    masked_q      <= masked;
    saturated_q   <= saturated;
  end

  always_comb begin
    logic [POP_W-1:0] masked_pop;
    logic [POP_W-1:0] saturated_pop;
    masked_pop = '0;
    saturated_pop = '0;
    for (int unsigned t = 0; t < WORD_TOWERS; t++) begin
      masked_pop = masked_pop + POP_W'(masked_q[t]);
      saturated_pop = saturated_pop + POP_W'(saturated_q[t]);
    end
    masked_next = (count_first_q ? '0 : masked_sum_q) + TOWER_COUNT_W'(masked_pop);
    saturated_next = (count_first_q ? '0 : saturated_sum_q) + TOWER_COUNT_W'(saturated_pop);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      masked_sum_q <= '0;
      saturated_sum_q <= '0;
      masked_total_q <= '0;
      saturated_total_q <= '0;
      counts_valid_q <= 1'b0;
    end else begin
      if (count_valid_q) begin
        masked_sum_q <= masked_next;
        saturated_sum_q <= saturated_next;
      end
      if (count_valid_q && count_last_q) begin
        masked_total_q <= masked_next;
        saturated_total_q <= saturated_next;
      end
      counts_valid_q <= row_valid_q && row_q.slot == GAP_SLOT;
    end
  end

  assign rows.counts_valid = counts_valid_q;
  assign rows.masked = masked_total_q;
  assign rows.saturated = saturated_total_q;

endmodule
