// Cluster finder checks: window contract, event separation, queues, done pulses, seed spacing and residuals
module dpf_calo_cluster_chk
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA = 32,
    parameter int unsigned N_CORE = 8,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned FILL_W = 3
) (
    input logic clk,
    input logic rst,

    input logic window_shift,
    input dpf_calo_row_t [WINDOW_ROWS-1:0] window_rows,

    // Cluster links, EM in [0] and hadronic in [1]
    input logic [1:0] out_valid,
    input logic [1:0][63:0] out_word,
    input logic [1:0] out_done,
    input logic [1:0][CLUSTER_COUNT_W-1:0] out_count,
    input logic [CLUSTER_COUNT_W-1:0] had_failed,

    // Queue inputs and fills
    input logic [1:0][N_CORE/2-1:0] push_valid,
    input logic [1:0] push_done,
    input logic [1:0] push_parity,
    input logic [1:0][FILL_W-1:0] fill,

    // Rows c - 2 to c + 2 as the EM finder reads them
    input logic [4:0][N_CORE/2+COVER_HALO+3:0][ET_W-1:0] em_ecal,
    input logic [4:0][N_CORE/2+COVER_HALO+3:0][ET_W-1:0] em_hcal,
    input logic [4:0][N_CORE/2+COVER_HALO+3:0] em_sat_e,

    // Residuals of the hadronic finder and its sent EM seeds, {parity, slot, sent} per row
    input logic [4:0][N_CORE/2+3:0][TOTAL_W-1:0] had_residual,
    input logic [4:0][N_CORE/2+3:0] had_residual_sat,
    input logic [6:0][ROW_SLOT_W+N_CORE+2*COVER_HALO:0] had_history
);

  localparam int unsigned POSITIONS = N_CORE / 2;
  localparam int unsigned RADIUS = CLUSTER_RADIUS;
  localparam int unsigned NEAR = 2 * RADIUS + 1;
  localparam int unsigned SPAN = POSITIONS + 2 * RADIUS;
  localparam int unsigned FIRST_COLUMN = HALO - RADIUS;
  localparam int unsigned HISTORY = NEAR + 2;
  localparam int unsigned HISTORY_ROW = EM_LAG + 3;
  localparam int unsigned HAD_CENTRE = HAD_LAG + 3;
  localparam logic [ROW_SLOT_W-1:0] GAP_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);
  // Window rows[0] takes slot s three cycles after its last lane word, so slot 32 arrives in S + 85.
  localparam int unsigned GAP_ENTRY = ROW_FIRST_CYCLE + 3 + 2 * (ROW_SLOTS - 1);
  localparam int unsigned DONE_LIMIT = RESULTS_CYCLE - GAP_ENTRY;
  localparam int unsigned QUEUE_PEAK = 2;
  localparam int unsigned KEPT = 4;

  logic pass;
  logic half_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      half_q <= 1'b0;
    end else begin
      half_q <= window_shift;
    end
  end

  assign pass = window_shift || half_q;

  // Window contract
  a_shift_spacing :
  assert property (@(posedge clk) disable iff (rst) window_shift |=> !window_shift);

  a_window_shift :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && window_shift |-> window_rows[WINDOW_ROWS-1:1] == $past(
      window_rows[WINDOW_ROWS-2:0]
  ));

  a_window_hold :
  assert property (@(posedge clk) disable iff (rst) !window_shift && !$past(rst) |-> window_rows == $past(window_rows));

  // Rows of another event and empty slots contribute nothing
  logic [NEAR-1:0] em_foreign;
  logic [NEAR-1:0] had_foreign;

  always_comb begin
    for (int unsigned d = 0; d < NEAR; d++) begin
      em_foreign[d] = !window_rows[EM_LAG+RADIUS-d].live ||
          window_rows[EM_LAG+RADIUS-d].parity != window_rows[EM_LAG].parity;
      had_foreign[d] = !window_rows[HAD_CENTRE+RADIUS-d].live ||
          window_rows[HAD_CENTRE+RADIUS-d].parity != window_rows[HAD_CENTRE].parity;
    end
  end

  for (genvar d = 0; d < NEAR; d++) begin : gen_foreign
    a_em_foreign_row :
    assert property (@(posedge clk) disable iff (rst) pass && em_foreign[d] |->
                     em_ecal[d] == '0 && em_hcal[d] == '0 && em_sat_e[d] == '0);

    a_had_foreign_row :
    assert property (@(posedge clk) disable iff (rst) pass && had_foreign[d] |->
                     had_residual[d] == '0 && had_residual_sat[d] == '0);
  end

  // The sent EM seeds of window row HISTORY_ROW + k are history entry k
  for (genvar k = 0; k < HISTORY; k++) begin : gen_history
    a_history_row :
    assert property (@(posedge clk) disable iff (rst) pass |->
                     had_history[k][ROW_SLOT_W+N_CORE+2*COVER_HALO:N_CORE+2*COVER_HALO] == {
      window_rows[HISTORY_ROW+k].parity, window_rows[HISTORY_ROW+k].slot
    });
  end

  // Residuals from the window and the sent seeds of the centre's event
  logic [HISTORY-1:0][MAX_COLUMNS-1:0] sent_column;
  logic [NEAR-1:0][SPAN-1:0][TOTAL_W-1:0] residual_ref;
  logic [NEAR-1:0][SPAN-1:0] residual_sat_ref;
  logic [NEAR-1:0][SPAN-1:0] covered_ref;

  always_comb begin
    for (int unsigned a = 0; a < HISTORY; a++) begin
      sent_column[a] = '0;
      if (had_history[HISTORY-1-a][ROW_SLOT_W+N_CORE+2*COVER_HALO] == window_rows[HAD_CENTRE].parity) begin
        sent_column[a][HALO-COVER_HALO+:N_CORE+2*COVER_HALO] = had_history[HISTORY-1-a][N_CORE+2*COVER_HALO-1:0];
      end
    end
    for (int unsigned d = 0; d < NEAR; d++) begin
      for (int unsigned m = 0; m < SPAN; m++) begin
        int unsigned column;
        dpf_calo_tower_t tower;
        column = FIRST_COLUMN + m + (half_q ? POSITIONS : 0);
        tower = window_rows[HAD_CENTRE+RADIUS-d].towers[column];
        covered_ref[d][m] = 1'b0;
        for (int unsigned a = 0; a < 3; a++) begin
          for (int unsigned k = 0; k < 3; k++) begin
            covered_ref[d][m] = covered_ref[d][m] || sent_column[d+a][column+k-1];
          end
        end
        residual_ref[d][m] = '0;
        residual_sat_ref[d][m] = 1'b0;
        if (!had_foreign[d]) begin
          residual_ref[d][m] = covered_ref[d][m] ? TOTAL_W'(tower.hcal) : TOTAL_W'(tower.ecal) + TOTAL_W'(tower.hcal);
          residual_sat_ref[d][m] = tower.sat_h || (!covered_ref[d][m] && tower.sat_e);
        end
      end
    end
  end

  a_residual :
  assert property (@(posedge clk) disable iff (rst) pass |->
                   had_residual == residual_ref && had_residual_sat == residual_sat_ref);

  // Queues
  for (genvar q = 0; q < 2; q++) begin : gen_queue
    int unsigned pushes;

    always_comb begin
      pushes = 32'(push_done[q]);
      for (int unsigned l = 0; l < POSITIONS; l++) begin
        pushes += 32'(push_valid[q][l]);
      end
    end

    a_queue_room :
    assert property (@(posedge clk) disable iff (rst) 32'(fill[q]) + pushes <= QUEUE_DEPTH);

    a_queue_peak :
    assert property (@(posedge clk) disable iff (rst) 32'(fill[q]) <= QUEUE_PEAK);

    // After an event's done is pushed, the words pushed until the next one belong to the next event
    logic done_seen_q;
    logic done_parity_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        done_seen_q <= 1'b0;
      end else if (push_done[q]) begin
        done_seen_q <= 1'b1;
      end
      if (push_done[q]) begin
        done_parity_q <= push_parity[q];
      end
    end

    a_word_event :
    assert property (@(posedge clk) disable iff (rst) |push_valid[q] && done_seen_q |-> push_parity[q] != done_parity_q);

    a_done_event :
    assert property (@(posedge clk) disable iff (rst) push_done[q] && done_seen_q |-> push_parity[q] != done_parity_q);
  end

  // Done pulses: one per event, by RESULTS_CYCLE, counting the words since the last one
  logic event_end;

  assign event_end = window_shift && window_rows[0].slot == GAP_SLOT;

  for (genvar q = 0; q < 2; q++) begin : gen_done
    logic pending_q;
    logic [7:0] age_q;
    logic [CLUSTER_COUNT_W-1:0] words_q;

    always_ff @(posedge clk) begin
      if (rst) begin
        pending_q <= 1'b0;
        age_q <= '0;
        words_q <= '0;
      end else begin
        if (event_end) begin
          pending_q <= 1'b1;
          age_q <= '0;
        end else if (out_done[q]) begin
          pending_q <= 1'b0;
        end else if (pending_q) begin
          age_q <= age_q + 1'b1;
        end
        if (out_done[q]) begin
          words_q <= '0;
        end else if (out_valid[q]) begin
          words_q <= words_q + 1'b1;
        end
      end
    end

    a_done_alone :
    assert property (@(posedge clk) disable iff (rst) !(out_done[q] && out_valid[q]));

    a_done_expected :
    assert property (@(posedge clk) disable iff (rst) out_done[q] |-> pending_q);

    a_done_missing :
    assert property (@(posedge clk) disable iff (rst) event_end |-> !pending_q);

    a_done_deadline :
    assert property (@(posedge clk) disable iff (rst) pending_q |-> 32'(age_q) < DONE_LIMIT);

    a_done_count :
    assert property (@(posedge clk) disable iff (rst) out_done[q] |-> out_count[q] == words_q);
  end

  a_had_failed :
  assert property (@(posedge clk) disable iff (rst) out_done[1] |-> had_failed == '0);

  // Seeds of one kind and event are at least 3 towers apart in eta or phi, and leave in raster order
  for (genvar q = 0; q < 2; q++) begin : gen_spacing
    logic signed [ETA_W-1:0] eta;
    logic [ROW_SLOT_W-1:0] row;
    logic [RING_W-1:0] ring;
    logic [KEPT-1:0] kept_q;
    logic [KEPT-1:0][ROW_SLOT_W-1:0] kept_row_q;
    logic [KEPT-1:0][RING_W-1:0] kept_ring_q;
    logic [KEPT-1:0] close;
    logic [RING_W-1:0] column_step;
    logic ordered;

    assign eta  = out_word[q][OBJ_ETA_LSB+:ETA_W];
    assign row  = ROW_SLOT_W'((eta >>> 4) + ETA_W'(N_ETA / 2));
    assign ring = out_word[q][OBJ_PHI_LSB+4+:RING_W];

    always_comb begin
      for (int unsigned k = 0; k < KEPT; k++) begin
        logic [RING_W-1:0] ring_step;
        ring_step = ring - kept_ring_q[k];
        close[k]  = kept_q[k] && row - kept_row_q[k] < 3 && (ring_step < 3 || ring_step > RING_W'(-3));
      end
      column_step = ring - kept_ring_q[0];
      ordered = !kept_q[0] || row > kept_row_q[0] ||
          (row == kept_row_q[0] && column_step != '0 && 32'(column_step) < N_CORE);
    end

    always_ff @(posedge clk) begin
      if (rst || out_done[q]) begin
        kept_q <= '0;
      end else if (out_valid[q]) begin
        kept_q <= {kept_q[KEPT-2:0], 1'b1};
        kept_row_q <= {kept_row_q[KEPT-2:0], row};
        kept_ring_q <= {kept_ring_q[KEPT-2:0], ring};
      end
    end

    a_seed_spacing :
    assert property (@(posedge clk) disable iff (rst) out_valid[q] |-> close == '0);

    a_raster_order :
    assert property (@(posedge clk) disable iff (rst) out_valid[q] |-> ordered);

    a_seed_row :
    assert property (@(posedge clk) disable iff (rst) out_valid[q] |-> 32'(row) < N_ETA);
  end

endmodule

bind dpf_calo_clusters dpf_calo_cluster_chk #(
    .N_ETA(N_ETA),
    .N_CORE(N_CORE),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FILL_W(FILL_W)
) u_cluster_chk (
    .clk(clk),
    .rst(rst),
    .window_shift(window.shift),
    .window_rows(window.rows),
    .out_valid({had.valid, em.valid}),
    .out_word({had.word, em.word}),
    .out_done({had.done, em.done}),
    .out_count({had.count, em.count}),
    .had_failed(had.failed),
    .push_valid({had_push_valid, em_push_valid}),
    .push_done({had_push_done, em_push_done}),
    .push_parity({had_push_parity, em_push_parity}),
    .fill({had_fill, em_fill}),
    .em_ecal(u_em.ecal),
    .em_hcal(u_em.hcal),
    .em_sat_e(u_em.sat_e),
    .had_residual(u_had.residual),
    .had_residual_sat(u_had.residual_sat),
    .had_history(u_had.history_q)
);
