// Sector sorting of one event's candidates.
// Each lane ranks its region records and keeps 32 candidates per region, and one merge engine folds the ranked
// regions into the event's list of 64, lane 0 first when both lanes deliver together. The event ends with the last
// record of every lane. From that cycle a fixed timer reads the finished list, works out the loss counts and hands
// the formatted words to the output unit, so the output schedule never depends on the lane count.
module dpf_sorter
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4
) (
    input logic clk,
    input logic rst,

    dpf_cand_if.sink cands,
    dpf_sorted_if.source sorted
);

  localparam int unsigned LANES = dpf_lanes(N_REGIONS);
  localparam int unsigned N_CAND = N_TRK + N_HAD + N_EM + N_MU;
  localparam int unsigned SLOT_W = $clog2(N_CAND);
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned MERGE_LAT = 3;

  // The list is read when lane 1's last merge has finished, RANK_LAT + 2 * MERGE_LAT = 14 cycles after the event's
  // last record, and the sums one cycle later. The next event's first record comes 11 cycles after the last one at
  // the earliest, so its merge starts at cycle 19, rewriting the sums at the end of that cycle and the list at the end
  // of cycle 21.
  localparam int unsigned RANK_LAT = 8;
  localparam int unsigned READ_AT = RANK_LAT + 2 * MERGE_LAT;
  localparam int unsigned HANDOVER_AT = SORT_LAT - 1;

  // Event boundaries
  logic event_open_q;
  logic [LANES-1:0] lane_done_q;
  logic [LANES-1:0] lane_done_next;
  logic any_valid;
  logic event_complete;
  logic [LANE_W-1:0] first_lane;
  logic [LANE_W-1:0] final_lane;
  dpf_tag_t event_tag_q;

  always_comb begin
    any_valid  = 1'b0;
    first_lane = '0;
    final_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (cands.valid[l]) begin
        first_lane = LANE_W'(l);
      end
    end
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_done_next[l] = lane_done_q[l] | (cands.valid[l] & cands.last[l]);
      if (cands.valid[l]) begin
        any_valid  = 1'b1;
        final_lane = LANE_W'(l);
      end
    end
    event_complete = any_valid & (&lane_done_next);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      event_open_q <= 1'b0;
      lane_done_q  <= '0;
    end else if (event_complete) begin
      event_open_q <= 1'b0;
      lane_done_q  <= '0;
    end else begin
      event_open_q <= event_open_q | any_valid;
      lane_done_q  <= lane_done_next;
    end
  end

  always_ff @(posedge clk) begin
    if (event_complete) begin
      event_tag_q <= cands.tag[final_lane];
    end
  end

  // Lanes
  logic [LANES-1:0] lane_first_q;
  logic [LANES-1:0][REGION_W-1:0] lane_region_q;
  logic [LANES-1:0][COUNT_W-1:0] lane_trunc_q;
  logic [LANES-1:0][COUNT_W-1:0] lane_pileup_q;

  logic rank_valid[LANES];
  dpf_cand_t rank_cand[LANES][N_REGION_CANDS];
  logic [SLOT_W-1:0] rank_slot[LANES][N_REGION_CANDS];
  logic [COUNT_W-1:0] rank_region_trunc[LANES];
  logic [COUNT_W-1:0] rank_kept_nobj[LANES];
  logic [COUNT_W-1:0] rank_boundary[LANES];
  logic [LANES-1:0] launch;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    always_ff @(posedge clk) begin
      if (cands.valid[l]) begin
        lane_first_q[l]  <= !event_open_q && first_lane == LANE_W'(l);
        lane_region_q[l] <= cands.region[l];
        lane_trunc_q[l]  <= cands.trunc[l];
        lane_pileup_q[l] <= cands.pileup[l];
      end
    end

    dpf_sort_rank #(
        .N_CAND (N_CAND),
        .LATENCY(RANK_LAT)
    ) u_rank (
        .clk(clk),
        .rst(rst),
        .in_valid(cands.valid[l]),
        .in_cand(cands.cand[l]),
        .out_valid(rank_valid[l]),
        .out_cand(rank_cand[l]),
        .out_slot(rank_slot[l]),
        .out_region_trunc(rank_region_trunc[l]),
        .out_kept_nobj(rank_kept_nobj[l]),
        .out_boundary(rank_boundary[l])
    );

    // Lane l merges MERGE_LAT * l cycles after its ranking is ready
    if (l == 0) begin : g_now
      assign launch[l] = rank_valid[l];
    end else begin : g_later
      localparam int unsigned WAIT = MERGE_LAT * l;
      logic [WAIT-1:0] wait_q;
      always_ff @(posedge clk) begin
        if (rst) begin
          wait_q <= '0;
        end else begin
          wait_q <= WAIT'({wait_q, rank_valid[l]});
        end
      end
      assign launch[l] = wait_q[WAIT-1];
    end
  end

  // Merge lane select, held while the merge runs
  logic merge_start;
  logic [LANE_W-1:0] launch_lane;
  logic [LANE_W-1:0] merge_lane_q;
  logic [LANE_W-1:0] merge_lane;

  always_comb begin
    merge_start = |launch;
    launch_lane = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (launch[l]) begin
        launch_lane = LANE_W'(l);
      end
    end
    merge_lane = merge_start ? launch_lane : merge_lane_q;
  end

  always_ff @(posedge clk) begin
    if (merge_start) begin
      merge_lane_q <= launch_lane;
    end
  end

  logic merge_first;
  logic [REGION_W-1:0] merge_region;
  dpf_cand_t list_cand[N_OUT];
  logic [REGION_W-1:0] list_region[N_OUT];

  assign merge_first  = lane_first_q[merge_lane];
  assign merge_region = lane_region_q[merge_lane];

  dpf_sort_merge #(
      .SLOT_W(SLOT_W)
  ) u_merge (
      .clk(clk),
      .rst(rst),
      .start(merge_start),
      .first(merge_first),
      .in_region(merge_region),
      .in_cand(rank_cand[merge_lane]),
      .in_slot(rank_slot[merge_lane]),
      .list_cand(list_cand),
      .list_region(list_region)
  );

  // Loss sums of the event
  logic [N_REGIONS-1:0][TRAILER_REGION_W-1:0] region_loss_q;
  logic [N_REGIONS-1:0][TRAILER_REGION_W-1:0] region_kept_q;
  logic [COUNT_W-1:0] regz_sum_q;
  logic [COUNT_W-1:0] pileup_sum_q;
  logic [COUNT_W-1:0] boundary_sum_q;
  logic [COUNT_W-1:0] region_trunc_sum_q;
  logic [COUNT_W-1:0] kept_sum_q;

  always_ff @(posedge clk) begin
    if (merge_start) begin
      logic [COUNT_W:0] loss;
      loss = {1'b0, lane_trunc_q[merge_lane]} + {1'b0, rank_region_trunc[merge_lane]};
      for (int unsigned r = 0; r < N_REGIONS; r++) begin
        if (merge_region == REGION_W'(r)) begin
          region_loss_q[r] <= (|loss[COUNT_W:TRAILER_REGION_W]) ? '1 : loss[TRAILER_REGION_W-1:0];
          region_kept_q[r] <= TRAILER_REGION_W'(rank_kept_nobj[merge_lane]);
        end else if (merge_first) begin
          region_loss_q[r] <= '0;
          region_kept_q[r] <= '0;
        end
      end
      if (merge_first) begin
        regz_sum_q <= lane_trunc_q[merge_lane];
        pileup_sum_q <= lane_pileup_q[merge_lane];
        boundary_sum_q <= rank_boundary[merge_lane];
        region_trunc_sum_q <= rank_region_trunc[merge_lane];
        kept_sum_q <= rank_kept_nobj[merge_lane];
      end else begin
        regz_sum_q <= regz_sum_q + lane_trunc_q[merge_lane];
        pileup_sum_q <= pileup_sum_q + lane_pileup_q[merge_lane];
        boundary_sum_q <= boundary_sum_q + rank_boundary[merge_lane];
        region_trunc_sum_q <= region_trunc_sum_q + rank_region_trunc[merge_lane];
        kept_sum_q <= kept_sum_q + rank_kept_nobj[merge_lane];
      end
    end
  end

  // Finish timer, finish_q[k] high k + 1 cycles after the last record
  logic [HANDOVER_AT-2:0] finish_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      finish_q <= '0;
      sorted.valid <= 1'b0;
    end else begin
      finish_q <= {finish_q[HANDOVER_AT-3:0], event_complete};
      sorted.valid <= finish_q[HANDOVER_AT-2];
    end
  end

  // Read the list
  logic [N_REGIONS-1:0][TRAILER_REGION_W-1:0] final_region_q;
  logic [COUNT_W-1:0] final_sum_q;

  // Sum of N_OUT terms as a balanced tree: log2(N_OUT) adder levels instead of a chain of N_OUT.
  // The sums are modulo 2^COUNT_W like a chain; a region's count is then cut to its trailer field.
  function automatic logic [COUNT_W-1:0] tree_sum(input logic [N_OUT-1:0][COUNT_W-1:0] terms);
    logic [N_OUT-1:0][COUNT_W-1:0] acc;
    acc = terms;
    for (int unsigned step = 1; step < N_OUT; step = step * 2) begin
      for (int unsigned i = 0; i + step < N_OUT; i = i + 2 * step) begin
        acc[i] = acc[i] + acc[i+step];
      end
    end
    return acc[0];
  endfunction

  always_ff @(posedge clk) begin
    if (finish_q[READ_AT-1]) begin
      logic [N_OUT-1:0][COUNT_W-1:0] all_terms;
      for (int unsigned p = 0; p < N_OUT; p++) begin
        logic [63:0] word;
        word = '0;
        if (list_cand[p].valid) begin
          word[CW_PT_LSB+:PT_W] = list_cand[p].pt;
          word[CW_ETA_LSB+:ETA_W] = list_cand[p].eta;
          word[CW_PHI_LSB+:PHI_W] = list_cand[p].phi;
          word[CW_Z0_LSB+:Z0_W] = list_cand[p].z0;
          word[CW_TYPE_LSB+:$bits(dpf_ctype_e)] = list_cand[p].ctype;
          word[CW_REGION_LSB+:REGION_W] = list_region[p];
          word[CW_NOBJ_LSB+:$bits(list_cand[p].nobj)] = list_cand[p].nobj;
        end
        sorted.word[p] <= word;
      end

      for (int unsigned r = 0; r < N_REGIONS; r++) begin
        logic [N_OUT-1:0][COUNT_W-1:0] terms;
        for (int unsigned p = 0; p < N_OUT; p++) begin
          terms[p] = (list_cand[p].valid && list_region[p] == REGION_W'(r)) ?
              COUNT_W'(list_cand[p].nobj) : '0;
        end
        final_region_q[r] <= TRAILER_REGION_W'(tree_sum(terms));
      end

      for (int unsigned p = 0; p < N_OUT; p++) begin
        all_terms[p] = list_cand[p].valid ? COUNT_W'(list_cand[p].nobj) : '0;
      end
      final_sum_q <= tree_sum(all_terms);
    end
  end

  // Loss counts
  always_ff @(posedge clk) begin
    if (finish_q[READ_AT]) begin
      logic [63:0] region_counts;
      region_counts = '0;
      for (int unsigned r = 0; r < N_REGIONS; r++) begin
        logic [TRAILER_REGION_W:0] count;
        count = {1'b0, region_loss_q[r]} + {1'b0, region_kept_q[r] - final_region_q[r]};
        region_counts[TRAILER_REGION_W*r+:TRAILER_REGION_W] =
            count[TRAILER_REGION_W] ? '1 : count[TRAILER_REGION_W-1:0];
      end
      sorted.region_counts <= region_counts;
      sorted.tag <= event_tag_q;
      sorted.causes.drops <= event_tag_q.drops;
      sorted.causes.outside <= event_tag_q.outside;
      sorted.causes.regz_trunc <= regz_sum_q;
      sorted.causes.region_trunc <= region_trunc_sum_q;
      sorted.causes.sector_trunc <= kept_sum_q - final_sum_q;
      sorted.causes.pileup <= pileup_sum_q;
      sorted.causes.boundary <= boundary_sum_q;
    end
  end

endmodule
