// One column of the Hough array: two buffers, chosen by event parity, of N_PHI rows x N_LAYERS layer cells.
// The fill inputs are registered, and in the next cycle each layer writes up to two adjacent rows of the fill
// buffer. Candidate bits are kept per row and recomputed from the cells' next state, so they are final in the
// cycle after an event's last write. The readout sees the rows, the non-empty bit and, when selected, the cells
// of the read buffer.
module dpf_tf_hough_column
  import dpf_tf_pkg::*;
#(
    parameter  int unsigned N_PHI = 32,
    localparam int unsigned ROW_W = $clog2(N_PHI)
) (
    input logic clk,
    input logic rst,

    input logic [N_LAYERS-1:0] fill_low,
    input logic [N_LAYERS-1:0] fill_high,
    input logic [N_LAYERS-1:0][ROW_W-1:0] fill_row,
    input logic [N_LAYERS-1:0][STUB_ID_W-1:0] fill_id,
    input logic fill_clear,
    input logic fill_buffer,
    input logic [2:0] min_layers,
    output logic [N_LAYERS-1:0] overflow_low,
    output logic [N_LAYERS-1:0] overflow_high,

    input logic read_load,
    input logic read_parity,
    output logic read_buffer,
    input logic read_select,
    output logic [N_PHI-1:0] read_rows,
    output logic read_nonempty,
    output dpf_tf_cell_t [N_LAYERS-1:0] read_cells[N_PHI]
);

  localparam int unsigned BUFFERS = 2;

  // Fill inputs
  logic [N_LAYERS-1:0] low_q;
  logic [N_LAYERS-1:0] high_q;
  logic [N_LAYERS-1:0][ROW_W-1:0] row_q;
  logic [N_LAYERS-1:0][STUB_ID_W-1:0] id_q;
  logic clear_q;
  logic buffer_q;
  logic [2:0] min_layers_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      low_q    <= '0;
      high_q   <= '0;
      clear_q  <= 1'b0;
      buffer_q <= 1'b0;
    end else begin
      low_q    <= fill_low;
      high_q   <= fill_high;
      clear_q  <= fill_clear;
      buffer_q <= fill_buffer;
    end
    row_q <= fill_row;
    id_q <= fill_id;
    min_layers_q <= min_layers;
  end

  // Row write enables
  // A high row at lo + 1 wraps to row 0 when lo is -1, which the one-hot rotate gives for free.
  logic [N_LAYERS-1:0][N_PHI-1:0] low_rows;
  logic [N_LAYERS-1:0][N_PHI-1:0] high_rows;
  logic [N_LAYERS-1:0][N_PHI-1:0] write_rows;

  always_comb begin
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
      logic [N_PHI-1:0] one_hot;
      one_hot = N_PHI'(1) << row_q[l];
      low_rows[l] = low_q[l] ? one_hot : '0;
      high_rows[l] = high_q[l] ? {one_hot[N_PHI-2:0], one_hot[N_PHI-1]} : '0;
      write_rows[l] = low_rows[l] | high_rows[l];
    end
  end

  // Cells
  // Packed, so that synthesis keeps the cells as flops rather than inferring a memory
  dpf_tf_cell_t [BUFFERS-1:0][N_PHI-1:0][N_LAYERS-1:0] cell_q;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    logic fill_here;
    logic clear_here;

    assign fill_here  = buffer_q == 1'(b) && !clear_q;
    assign clear_here = buffer_q == 1'(b) && clear_q;

    always_ff @(posedge clk) begin
      for (int unsigned w = 0; w < N_PHI; w++) begin
        for (int unsigned l = 0; l < N_LAYERS; l++) begin
          if (clear_here) begin
            cell_q[b][w][l].hits <= '0;
          end else if (fill_here && write_rows[l][w]) begin
            case (cell_q[b][w][l].hits)
              2'd0: begin
                cell_q[b][w][l].hits   <= 2'd1;
                cell_q[b][w][l].ids[0] <= id_q[l];
              end
              2'd1: begin
                cell_q[b][w][l].hits   <= 2'd2;
                cell_q[b][w][l].ids[1] <= id_q[l];
              end
              default: cell_q[b][w][l].hits <= 2'd3;
            endcase
          end
        end
      end
    end
  end

  // Candidate bits from the next state of the fill buffer
  // Buffer reads are written as two-way selects, because an indexed read of the unpacked buffer array made the
  // elaboration build a multiplexer over the whole buffer for every bit.
  logic [BUFFERS-1:0][N_PHI-1:0] cand_q;
  logic [BUFFERS-1:0] nonempty_q;
  logic [N_PHI-1:0] cand_next;

  always_comb begin
    for (int unsigned w = 0; w < N_PHI; w++) begin
      logic [2:0] layers;
      layers = '0;
      for (int unsigned l = 0; l < N_LAYERS; l++) begin
        layers = layers + 3'((buffer_q ? cell_q[1][w][l].hits : cell_q[0][w][l].hits) != '0 || write_rows[l][w]);
      end
      cand_next[w] = layers >= min_layers_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BUFFERS; b++) begin
      if (buffer_q == 1'(b)) begin
        cand_q[b] <= clear_q ? '0 : cand_next;
        nonempty_q[b] <= !clear_q && |cand_next;
      end
    end
  end

  // Overflows, one per fill into a layer that already holds two IDs
  always_ff @(posedge clk) begin
    if (rst) begin
      overflow_low  <= '0;
      overflow_high <= '0;
    end else begin
      for (int unsigned l = 0; l < N_LAYERS; l++) begin
        logic [N_PHI-1:0] full;
        for (int unsigned w = 0; w < N_PHI; w++) begin
          full[w] = buffer_q ? cell_q[1][w][l].hits[1] : cell_q[0][w][l].hits[1];
        end
        overflow_low[l]  <= !clear_q && |(low_rows[l] & full);
        overflow_high[l] <= !clear_q && |(high_rows[l] & full);
      end
    end
  end

  // Read port
  // The read buffer select is loaded with the parity of the event that is read next.
  logic read_buffer_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_buffer_q <= 1'b0;
    end else if (read_load) begin
      read_buffer_q <= read_parity;
    end
  end

  assign read_buffer = read_buffer_q;

  assign read_rows = cand_q[read_buffer_q];
  assign read_nonempty = nonempty_q[read_buffer_q];

  always_comb begin
    for (int unsigned w = 0; w < N_PHI; w++) begin
      read_cells[w] = read_select ? (read_buffer_q ? cell_q[1][w] : cell_q[0][w]) : '0;
    end
  end

endmodule
