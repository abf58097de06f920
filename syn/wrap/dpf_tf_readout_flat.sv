// Flat-ported dpf_tf_readout for synthesis
module dpf_tf_readout_flat
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_COLUMNS = 8,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned FIRST_COLUMN = 7,
    parameter bit DESCENDING = 1'b1
) (
    input logic clk,
    input logic rst,

    input logic init,
    input logic [1:0] init_store_buffer,
    input logic init_bank,

    input logic [N_COLUMNS-1:0][N_PHI-1:0] rows,
    input logic [N_COLUMNS-1:0] nonempty,
    input dpf_tf_cell_t [N_COLUMNS-1:0][N_PHI-1:0][N_LAYERS-1:0] cells,
    output logic [N_COLUMNS-1:0] select,

    output logic cand_start,
    output logic cand_valid,
    output logic [4:0] cand_column,
    output logic [5:0] cand_row,
    output dpf_tf_cell_t [N_LAYERS-1:0] cand_cells,
    output logic [1:0] cand_store_buffer,
    output logic cand_bank,

    output logic count_valid,
    output logic [1:0] count_buffer,
    output logic [CAND_W-1:0] count
);

  dpf_tf_cand_if cand ();

  logic [N_PHI-1:0] rows_array[N_COLUMNS];
  dpf_tf_cell_t [N_LAYERS-1:0] cells_array[N_COLUMNS][N_PHI];

  for (genvar c = 0; c < N_COLUMNS; c++) begin : g_column
    assign rows_array[c] = rows[c];
    for (genvar w = 0; w < N_PHI; w++) begin : g_row
      assign cells_array[c][w] = cells[c][w];
    end
  end

  assign cand_start = cand.start;
  assign cand_valid = cand.valid;
  assign cand_column = cand.column;
  assign cand_row = cand.row;
  assign cand_cells = cand.cells;
  assign cand_store_buffer = cand.store_buffer;
  assign cand_bank = cand.bank;

  dpf_tf_readout #(
      .N_COLUMNS(N_COLUMNS),
      .N_PHI(N_PHI),
      .FIRST_COLUMN(FIRST_COLUMN),
      .DESCENDING(DESCENDING)
  ) u_readout (
      .clk(clk),
      .rst(rst),
      .init(init),
      .init_store_buffer(init_store_buffer),
      .init_bank(init_bank),
      .rows(rows_array),
      .nonempty(nonempty),
      .cells(cells_array),
      .select(select),
      .cand(cand),
      .count_valid(count_valid),
      .count_buffer(count_buffer),
      .count(count)
  );

endmodule
