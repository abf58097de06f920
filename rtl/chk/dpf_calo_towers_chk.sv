// Row stream checks of dpf_calo_towers: slot order and spacing, empty slots, masks and the tower counts
module dpf_calo_towers_chk
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA  = 32,
    parameter int unsigned N_CORE = 8
) (
    input logic clk,
    input logic rst,

    input dpf_calo_cfg_t [1:0] bank,

    input logic rows_valid,
    input dpf_calo_row_t row,
    input logic counts_valid,
    input logic [TOWER_COUNT_W-1:0] masked,
    input logic [TOWER_COUNT_W-1:0] saturated
);

  localparam int unsigned COLUMNS = N_CORE + 2 * HALO;
  localparam logic [MAX_COLUMNS-1:0] OUTSIDE = MAX_COLUMNS'(~((64'd1 << COLUMNS) - 1));
  localparam logic [ROW_SLOT_W-1:0] GAP_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);

  // Previous slot
  logic seen_q;
  logic [ROW_SLOT_W-1:0] last_slot_q;
  logic last_parity_q;
  logic last_bank_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_q <= 1'b0;
    end else if (rows_valid) begin
      seen_q <= 1'b1;
    end
    if (rows_valid) begin
      last_slot_q   <= row.slot;
      last_parity_q <= row.parity;
      last_bank_q   <= row.bank;
    end
  end

  a_slot_spacing :
  assert property (@(posedge clk) disable iff (rst) rows_valid |=> !rows_valid);

  a_slot_stream :
  assert property (@(posedge clk) disable iff (rst) rows_valid && row.slot != GAP_SLOT |-> ##2 rows_valid);

  a_event_follows :
  assert property (@(posedge clk) disable iff (rst) rows_valid && seen_q && row.slot == '0 |-> $past(
      rows_valid, 2
  ) && last_slot_q == GAP_SLOT);

  a_slot_order :
  assert property (@(posedge clk) disable iff (rst) rows_valid && seen_q |->
                   row.slot == (last_slot_q == GAP_SLOT ? '0 : last_slot_q + 1'b1));

  a_slot_range :
  assert property (@(posedge clk) disable iff (rst) rows_valid |-> row.slot <= GAP_SLOT);

  a_event_parity :
  assert property (@(posedge clk) disable iff (rst) rows_valid && seen_q |->
                   (row.parity == last_parity_q) == (row.slot != '0));

  a_event_bank :
  assert property (@(posedge clk) disable iff (rst) rows_valid && seen_q && row.slot != '0 |-> row.bank == last_bank_q);

  a_live :
  assert property (@(posedge clk) disable iff (rst) rows_valid |-> row.live == (32'(row.slot) < N_ETA));

  a_empty_slot :
  assert property (@(posedge clk) disable iff (rst) rows_valid && !row.live |-> row.towers == '0);

  // Towers outside the grid and masked towers
  logic [MAX_COLUMNS-1:0] mask_row;
  logic [MAX_COLUMNS-1:0] nonzero;

  assign mask_row = bank[row.bank].mask[row.slot[4:0]];

  always_comb begin
    for (int unsigned j = 0; j < MAX_COLUMNS; j++) begin
      nonzero[j] = row.towers[j] != '0;
    end
  end

  a_outside_columns :
  assert property (@(posedge clk) disable iff (rst) rows_valid |-> (nonzero & OUTSIDE) == '0);

  a_masked_towers :
  assert property (@(posedge clk) disable iff (rst) rows_valid && row.live |-> (nonzero & mask_row) == '0);

  // Tower counts, recounted from the rows and the masks
  logic [TOWER_COUNT_W-1:0] row_masked;
  logic [TOWER_COUNT_W-1:0] row_saturated;
  logic [TOWER_COUNT_W-1:0] masked_q;
  logic [TOWER_COUNT_W-1:0] saturated_q;

  always_comb begin
    row_masked = '0;
    row_saturated = '0;
    for (int unsigned j = 0; j < COLUMNS; j++) begin
      row_masked = row_masked + TOWER_COUNT_W'(mask_row[j]);
      row_saturated = row_saturated + TOWER_COUNT_W'(row.towers[j].sat_e || row.towers[j].sat_h);
    end
    if (!row.live) begin
      row_masked = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rows_valid) begin
      masked_q <= (row.slot == '0 ? '0 : masked_q) + row_masked;
      saturated_q <= (row.slot == '0 ? '0 : saturated_q) + row_saturated;
    end
  end

  a_counts_cycle :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> counts_valid == $past(
      rows_valid && row.slot == GAP_SLOT
  ));

  a_counts :
  assert property (@(posedge clk) disable iff (rst) counts_valid |-> masked == masked_q && saturated == saturated_q);

endmodule

bind dpf_calo_towers dpf_calo_towers_chk #(
    .N_ETA (N_ETA),
    .N_CORE(N_CORE)
) u_towers_chk (
    .clk(clk),
    .rst(rst),
    .bank(cfg.bank),
    .rows_valid(rows.valid),
    .row(rows.row),
    .counts_valid(rows.counts_valid),
    .masked(rows.masked),
    .saturated(rows.saturated)
);
