// One readout lane: lists the candidates of its columns, walking outward from q/pT = 0 and by ascending row.
// At init we take the first two non-empty columns, and from then on the loop is a find-first-set and clear on the
// current column's row vector. When a column runs out, the next one is already waiting and the one after it is
// picked from the remaining columns, so empty columns cost no cycle. The cell of a candidate is read in the cycle
// it is found, and at most LANE_TRACKS candidates leave per event.
module dpf_tf_readout
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_COLUMNS = 8,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned FIRST_COLUMN = 7,
    parameter bit DESCENDING = 1'b1,
    localparam int unsigned ROW_W = $clog2(N_PHI),
    localparam int unsigned WALK_W = $clog2(N_COLUMNS)
) (
    input logic clk,
    input logic rst,

    input logic init,
    input logic [STORE_BUFFER_W-1:0] init_store_buffer,
    input logic init_bank,

    input logic [N_PHI-1:0] rows[N_COLUMNS],
    input logic [N_COLUMNS-1:0] nonempty,
    input dpf_tf_cell_t [N_LAYERS-1:0] cells[N_COLUMNS][N_PHI],
    output logic [N_COLUMNS-1:0] select,

    dpf_tf_cand_if.source cand,

    output logic count_valid,
    output logic [STORE_BUFFER_W-1:0] count_buffer,
    output logic [CAND_W-1:0] count
);

  localparam int unsigned EMIT_W = $clog2(LANE_TRACKS + 1);

  // Lowest set bit as a one-hot, from a log-depth prefix OR
  function automatic logic [N_PHI-1:0] lowest_row(input logic [N_PHI-1:0] bits);
    logic [N_PHI-1:0] below;
    below = bits;
    for (int unsigned span = 1; span < N_PHI; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic logic [N_COLUMNS-1:0] lowest_column(input logic [N_COLUMNS-1:0] bits);
    logic [N_COLUMNS-1:0] below;
    below = bits;
    for (int unsigned span = 1; span < N_COLUMNS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic logic [ROW_W-1:0] row_index(input logic [N_PHI-1:0] one_hot);
    logic [ROW_W-1:0] index;
    index = '0;
    for (int unsigned w = 0; w < N_PHI; w++) begin
      index = index | (one_hot[w] ? ROW_W'(w) : '0);
    end
    return index;
  endfunction

  function automatic logic [WALK_W-1:0] walk_index(input logic [N_COLUMNS-1:0] one_hot);
    logic [WALK_W-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < N_COLUMNS; k++) begin
      index = index | (one_hot[k] ? WALK_W'(k) : '0);
    end
    return index;
  endfunction

  function automatic logic [N_PHI-1:0] column_rows(input logic [N_COLUMNS-1:0] one_hot);
    logic [N_PHI-1:0] result;
    result = '0;
    for (int unsigned k = 0; k < N_COLUMNS; k++) begin
      result = result | (one_hot[k] ? rows[k] : '0);
    end
    return result;
  endfunction

  // Walk state
  logic active_q;
  logic finding_first_q;
  logic [EMIT_W-1:0] emitted_q;
  logic [STORE_BUFFER_W-1:0] store_buffer_q;
  logic bank_q;

  logic current_valid_q;
  logic [WALK_W-1:0] current_walk_q;
  logic [N_COLUMNS-1:0] current_select_q;
  logic [N_PHI-1:0] current_rows_q;
  logic waiting_valid_q;
  logic [WALK_W-1:0] waiting_walk_q;
  logic [N_COLUMNS-1:0] waiting_select_q;
  logic [N_PHI-1:0] waiting_rows_q;
  logic [N_COLUMNS-1:0] remaining_q;

  logic [N_COLUMNS-1:0] first_column;
  logic [N_COLUMNS-1:0] second_column;
  logic [N_COLUMNS-1:0] picked_column;
  logic [N_PHI-1:0] found_row;
  logic [N_PHI-1:0] rows_left;
  logic emit;

  assign first_column = lowest_column(nonempty);
  assign second_column = lowest_column(nonempty & ~first_column);
  assign picked_column = lowest_column(remaining_q);
  assign found_row = lowest_row(current_rows_q);
  assign rows_left = current_rows_q & ~found_row;
  assign emit = active_q && current_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      active_q <= 1'b0;
      finding_first_q <= 1'b0;
      emitted_q <= '0;
      current_valid_q <= 1'b0;
      waiting_valid_q <= 1'b0;
    end else begin
      finding_first_q <= init;
      if (init) begin
        active_q <= 1'b1;
        emitted_q <= '0;
        current_valid_q <= |nonempty;
        waiting_valid_q <= |(nonempty & ~first_column);
      end else if (emit) begin
        emitted_q <= emitted_q + 1'b1;
        if (emitted_q == EMIT_W'(LANE_TRACKS - 1)) begin
          active_q <= 1'b0;
        end
        if (rows_left == '0) begin
          current_valid_q <= waiting_valid_q;
          waiting_valid_q <= |remaining_q;
        end
      end
    end
  end

  // The column selects drive the cell read multiplexers, so they leave reset one-hot or zero
  always_ff @(posedge clk) begin
    if (rst) begin
      current_select_q <= '0;
      waiting_select_q <= '0;
    end else if (init) begin
      current_select_q <= first_column;
      waiting_select_q <= second_column;
    end else if (emit && rows_left == '0) begin
      current_select_q <= waiting_select_q;
      waiting_select_q <= picked_column;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      store_buffer_q <= '0;
      bank_q <= 1'b0;
      current_walk_q <= '0;
      current_rows_q <= '0;
      waiting_walk_q <= '0;
      waiting_rows_q <= '0;
      remaining_q <= '0;
    end else if (init) begin
      store_buffer_q <= init_store_buffer;
      bank_q <= init_bank;
      current_walk_q <= walk_index(first_column);
      current_rows_q <= column_rows(first_column);
      waiting_walk_q <= walk_index(second_column);
      waiting_rows_q <= column_rows(second_column);
      remaining_q <= nonempty & ~first_column & ~second_column;
    end else if (emit) begin
      if (rows_left == '0) begin
        current_walk_q <= waiting_walk_q;
        current_rows_q <= waiting_rows_q;
        waiting_walk_q <= walk_index(picked_column);
        waiting_rows_q <= column_rows(picked_column);
        remaining_q <= remaining_q & ~picked_column;
      end else begin
        current_rows_q <= rows_left;
      end
    end
  end

  assign select = current_select_q;

  // Cell read
  dpf_tf_cell_t [N_LAYERS-1:0] found_cells;

  always_comb begin
    dpf_tf_cell_t [N_LAYERS-1:0] row_cells[N_PHI];
    for (int unsigned w = 0; w < N_PHI; w++) begin
      row_cells[w] = '0;
      for (int unsigned k = 0; k < N_COLUMNS; k++) begin
        row_cells[w] = row_cells[w] | cells[k][w];
      end
    end
    found_cells = '0;
    for (int unsigned w = 0; w < N_PHI; w++) begin
      found_cells = found_cells | (found_row[w] ? row_cells[w] : '0);
    end

    // IDs beyond the hit count are left over from an earlier event
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
      if (found_cells[l].hits == '0) begin
        found_cells[l].ids[0] = '0;
      end
      if (found_cells[l].hits < 2'd2) begin
        found_cells[l].ids[1] = '0;
      end
    end
  end

  // Candidate
  always_ff @(posedge clk) begin
    if (rst) begin
      cand.start <= 1'b0;
      cand.valid <= 1'b0;
    end else begin
      cand.start <= finding_first_q;
      cand.valid <= emit;
    end
    cand.column <= CAND_COLUMN_W'(DESCENDING ? FIRST_COLUMN - 32'(current_walk_q) : FIRST_COLUMN + 32'(current_walk_q));
    cand.row <= CAND_ROW_W'(row_index(found_row));
    cand.cells <= found_cells;
  end

  assign cand.store_buffer = store_buffer_q;
  assign cand.bank = bank_q;

  // Candidate count
  logic [N_COLUMNS*N_PHI-1:0] all_rows;

  always_comb begin
    for (int unsigned k = 0; k < N_COLUMNS; k++) begin
      all_rows[N_PHI*k+:N_PHI] = rows[k];
    end
  end

  dpf_tf_hough_count #(
      .WIDTH  (N_COLUMNS * N_PHI),
      .COUNT_W(CAND_W),
      .TAG_W  (STORE_BUFFER_W)
  ) u_count (
      .clk(clk),
      .rst(rst),
      .in_valid(init),
      .in_bits(all_rows),
      .in_tag(init_store_buffer),
      .out_valid(count_valid),
      .out_count(count),
      .out_tag(count_buffer)
  );


endmodule
