// Running sector list of one event, merged with one ranked region at a time.
// Each merge compares every list entry with every incoming entry, so the new place of an entry is its old place plus
// the number of entries of the other list that beat it. Entries placed at 64 or beyond fall off the list. A merge
// takes MERGE_LAT cycles, and the incoming region must hold its entries during that time. A merge flagged first
// starts from an empty list.
module dpf_sort_merge
  import dpf_pkg::*;
#(
    parameter int unsigned SLOT_W = 6,
    localparam int unsigned MERGE_LAT = 3
) (
    input logic clk,
    input logic rst,

    input logic start,
    input logic first,
    input logic [REGION_W-1:0] in_region,
    input dpf_cand_t in_cand[N_REGION_CANDS],
    input logic [SLOT_W-1:0] in_slot[N_REGION_CANDS],

    output dpf_cand_t list_cand[N_OUT],
    output logic [REGION_W-1:0] list_region[N_OUT]
);

  localparam int unsigned KEY_W = PT_W + REGION_W + SLOT_W;
  localparam int unsigned IN_COUNT_W = $clog2(N_REGION_CANDS + 1);
  localparam int unsigned LIST_COUNT_W = $clog2(N_OUT + 1);
  localparam int unsigned PLACE_W = $clog2(N_OUT + N_REGION_CANDS);

  logic [MERGE_LAT-2:0] stage_valid;

  // Higher key wins: pT first, then the lower region, then the lower slot
  function automatic logic [KEY_W-1:0] sort_key(input logic [PT_W-1:0] pt, input logic [REGION_W-1:0] region,
                                                input logic [SLOT_W-1:0] slot);
    return {pt, ~region, ~slot};
  endfunction

  logic [N_OUT-1:0][SLOT_W-1:0] list_slot;
  logic [N_OUT-1:0] list_live_q;
  logic [N_REGION_CANDS-1:0][N_OUT-1:0] in_beats_q;
  logic [N_OUT-1:0][IN_COUNT_W-1:0] list_shift_q;
  logic [N_REGION_CANDS-1:0][LIST_COUNT_W-1:0] in_shift_q;

  // Control
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[MERGE_LAT-3:0], start};
    end
  end

  // Compare
  always_ff @(posedge clk) begin
    if (start) begin
      for (int unsigned i = 0; i < N_OUT; i++) begin
        list_live_q[i] <= list_cand[i].valid & ~first;
      end
      for (int unsigned j = 0; j < N_REGION_CANDS; j++) begin
        for (int unsigned i = 0; i < N_OUT; i++) begin
          in_beats_q[j][i] <= sort_key(in_cand[j].pt, in_region, in_slot[j]) >
              sort_key(list_cand[i].pt, list_region[i], list_slot[i]);
        end
      end
    end
  end

  // Count
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int unsigned i = 0; i < N_OUT; i++) begin
        logic [IN_COUNT_W-1:0] count;
        count = '0;
        for (int unsigned j = 0; j < N_REGION_CANDS; j++) begin
          count = count + IN_COUNT_W'(in_cand[j].valid && in_beats_q[j][i]);
        end
        list_shift_q[i] <= count;
      end
      for (int unsigned j = 0; j < N_REGION_CANDS; j++) begin
        logic [LIST_COUNT_W-1:0] count;
        count = '0;
        for (int unsigned i = 0; i < N_OUT; i++) begin
          count = count + LIST_COUNT_W'(list_live_q[i] && !in_beats_q[j][i]);
        end
        in_shift_q[j] <= count;
      end
    end
  end

  // Place
  for (genvar p = 0; p < N_OUT; p++) begin : g_place
    always_ff @(posedge clk) begin
      if (rst) begin
        list_cand[p].valid <= 1'b0;
      end else if (stage_valid[1]) begin
        dpf_cand_t cand;
        logic [REGION_W-1:0] region;
        logic [SLOT_W-1:0] slot;
        cand   = '0;
        region = '0;
        slot   = '0;
        for (int unsigned i = 0; i <= p; i++) begin
          if (p - i <= N_REGION_CANDS && list_live_q[i] && PLACE_W'(list_shift_q[i]) == PLACE_W'(p - i)) begin
            cand   = cand | list_cand[i];
            region = region | list_region[i];
            slot   = slot | list_slot[i];
          end
        end
        for (int unsigned j = 0; j < N_REGION_CANDS && j <= p; j++) begin
          if (in_cand[j].valid && PLACE_W'(in_shift_q[j]) == PLACE_W'(p - j)) begin
            cand   = cand | in_cand[j];
            region = region | in_region;
            slot   = slot | in_slot[j];
          end
        end
        list_cand[p]   <= cand;
        list_region[p] <= region;
        list_slot[p]   <= slot;
      end
    end
  end

endmodule
