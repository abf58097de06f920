// Per-region ranking of one lane's candidates.
// We drop halo and removed candidates and rank the rest by pairwise comparison, a candidate's rank being the number
// of candidates that beat it (higher pT, or equal pT in a lower slot). The 32 best are placed in rank order and the
// objects represented by the others are counted as region truncations. The objects of the halo candidates are
// counted apart as linked across a boundary. A record enters every 11 cycles and its result appears four cycles
// later, held until the next result.
module dpf_sort_rank
  import dpf_pkg::*;
#(
    parameter  int unsigned N_CAND = 56,
    localparam int unsigned SLOT_W = $clog2(N_CAND),
    localparam int unsigned RANK_W = $clog2(N_CAND + 1)
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input dpf_cand_t in_cand[N_CAND],

    output logic out_valid,
    output dpf_cand_t out_cand[N_REGION_CANDS],
    output logic [SLOT_W-1:0] out_slot[N_REGION_CANDS],
    output logic [COUNT_W-1:0] out_region_trunc,
    output logic [COUNT_W-1:0] out_kept_nobj,
    output logic [COUNT_W-1:0] out_boundary
);

  localparam int unsigned KEEP_W = $clog2(N_REGION_CANDS);

  logic [2:0] stage_valid;

  dpf_cand_t [N_CAND-1:0] cand_q;
  logic [N_CAND-1:0] eligible_q;

  // Pairwise order, ge_q[i][j] for i < j means candidate i beats candidate j
  logic [N_CAND-1:0][N_CAND-1:0] ge_q;

  logic [N_CAND-1:0][RANK_W-1:0] rank_q;
  logic [N_CAND-1:0] keep_q;
  logic [COUNT_W-1:0] boundary_q;

  // Control
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[1:0], in_valid};
      out_valid   <= stage_valid[2];
    end
  end

  // Capture, held until the next record
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned i = 0; i < N_CAND; i++) begin
        cand_q[i] <= in_cand[i];
        eligible_q[i] <= in_cand[i].valid & ~in_cand[i].halo & ~in_cand[i].removed;
      end
    end
  end

  for (genvar i = 0; i < N_CAND; i++) begin : g_cand
    // Compare
    always_ff @(posedge clk) begin
      if (stage_valid[0]) begin
        for (int unsigned j = 0; j < N_CAND; j++) begin
          ge_q[i][j] <= (j > i) && (cand_q[i].pt >= cand_q[j].pt);
        end
      end
    end

    // Rank
    always_ff @(posedge clk) begin
      if (stage_valid[1]) begin
        logic [RANK_W-1:0] rank;
        rank = '0;
        for (int j = 0; j < i; j++) begin
          rank = rank + RANK_W'(eligible_q[j] && ge_q[j][i]);
        end
        for (int j = i + 1; j < int'(N_CAND); j++) begin
          rank = rank + RANK_W'(eligible_q[j] && !ge_q[i][j]);
        end
        rank_q[i] <= rank;
        keep_q[i] <= eligible_q[i] && (rank < RANK_W'(N_REGION_CANDS));
      end
    end
  end

  // Objects of halo candidates, removed or not
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      logic [COUNT_W-1:0] boundary;
      boundary = '0;
      for (int unsigned i = 0; i < N_CAND; i++) begin
        if (cand_q[i].valid && cand_q[i].halo) boundary = boundary + COUNT_W'(cand_q[i].nobj);
      end
      boundary_q <= boundary;
    end
  end

  // Place and count
  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      logic [COUNT_W-1:0] region_trunc;
      logic [COUNT_W-1:0] kept_nobj;
      for (int unsigned k = 0; k < N_REGION_CANDS; k++) begin
        dpf_cand_t cand;
        logic [SLOT_W-1:0] slot;
        cand = '0;
        slot = '0;
        for (int unsigned i = 0; i < N_CAND; i++) begin
          if (keep_q[i] && rank_q[i][KEEP_W-1:0] == KEEP_W'(k)) begin
            cand = cand | cand_q[i];
            slot = slot | SLOT_W'(i);
          end
        end
        cand.halo = 1'b0;
        cand.removed = 1'b0;
        out_cand[k] <= cand;
        out_slot[k] <= slot;
      end

      region_trunc = '0;
      kept_nobj = '0;
      for (int unsigned i = 0; i < N_CAND; i++) begin
        if (keep_q[i]) begin
          kept_nobj = kept_nobj + COUNT_W'(cand_q[i].nobj);
        end else if (eligible_q[i]) begin
          region_trunc = region_trunc + COUNT_W'(cand_q[i].nobj);
        end
      end
      out_region_trunc <= region_trunc;
      out_kept_nobj <= kept_nobj;
      out_boundary <= boundary_q;
    end
  end

endmodule
