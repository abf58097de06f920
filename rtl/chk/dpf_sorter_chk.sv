// Sorter checks
module dpf_sorter_chk
  import dpf_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter int unsigned SLOT_W = 6,
    parameter int unsigned HANDOVER_AT = 23,
    parameter int unsigned READ_AT = 10
) (
    input logic clk,
    input logic rst,

    input logic event_complete,
    input logic sorted_valid,
    input logic [HANDOVER_AT-2:0] finish_q,

    input logic rank_valid[LANES],
    input dpf_cand_t rank_cand[LANES][N_REGION_CANDS],
    input logic [SLOT_W-1:0] rank_slot[LANES][N_REGION_CANDS],

    input logic [LANES-1:0] launch,
    input logic merge_start,
    input logic merge_first,
    input logic [REGION_W-1:0] merge_region,
    input dpf_cand_t merge_cand[N_REGION_CANDS],
    input logic [SLOT_W-1:0] merge_slot[N_REGION_CANDS],
    input dpf_cand_t list_cand[N_OUT],
    input logic [REGION_W-1:0] list_region[N_OUT],
    input logic [N_OUT-1:0][SLOT_W-1:0] list_slot
);

  localparam int unsigned MERGE_LAT = 3;
  localparam int unsigned LIST_COUNT_W = $clog2(N_OUT + N_REGION_CANDS + 1);

  // Cycles out of reset
  // A look-back property holds only where no reset fell inside its window, because a reset aborts the merge
  // in flight. Bit k is set when the last k + 1 cycles were out of reset.
  logic [MERGE_LAT-1:0] settled_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[MERGE_LAT-2:0], 1'b1};
    end
  end

  // List occupancy
  logic [LIST_COUNT_W-1:0] list_count;
  logic [LIST_COUNT_W-1:0] merge_count;
  logic [LIST_COUNT_W-1:0] expected_count;

  always_comb begin
    list_count  = '0;
    merge_count = '0;
    for (int unsigned p = 0; p < N_OUT; p++) begin
      list_count = list_count + LIST_COUNT_W'(list_cand[p].valid);
    end
    for (int unsigned j = 0; j < N_REGION_CANDS; j++) begin
      merge_count = merge_count + LIST_COUNT_W'(merge_cand[j].valid);
    end
    expected_count = (merge_first ? '0 : list_count) + merge_count;
    if (expected_count > LIST_COUNT_W'(N_OUT)) begin
      expected_count = LIST_COUNT_W'(N_OUT);
    end
  end

  // Sector list order: pT down, then region up, then slot up, live entries first
  for (genvar p = 0; p + 1 < N_OUT; p++) begin : g_list
    a_list_order :
    assert property (@(posedge clk) disable iff (rst) list_cand[p+1].valid |-> list_cand[p].valid &&
        {list_cand[p].pt, ~list_region[p], ~list_slot[p]} > {list_cand[p+1].pt, ~list_region[p+1], ~list_slot[p+1]});
  end

  a_list_count :
  assert property (@(posedge clk) disable iff (rst) settled_q[MERGE_LAT-1] && $past(
      merge_start, MERGE_LAT
  ) |-> list_count == $past(
      expected_count, MERGE_LAT
  ));

  // Merge result
  // A live entry's rank is its place plus the incoming entries that beat it, because a_list_order keeps the list in
  // strict order. Entries ranked below N_OUT must sit at their rank, and with a_list_count no place is left for a
  // lost or doubled entry.
  localparam int unsigned KEY_W = PT_W + REGION_W + SLOT_W;
  localparam int unsigned RANK_W = $clog2(N_OUT + N_REGION_CANDS);
  localparam int unsigned PLACE_W = $clog2(N_OUT);

  logic [KEY_W-1:0] list_key[N_OUT];
  logic [KEY_W-1:0] merge_key[N_REGION_CANDS];
  logic list_kept_q[N_OUT];
  logic [RANK_W-1:0] list_rank_q[N_OUT];
  logic [KEY_W-1:0] list_key_q[N_OUT];
  logic merge_kept_q[N_REGION_CANDS];
  logic [RANK_W-1:0] merge_rank_q[N_REGION_CANDS];
  logic [KEY_W-1:0] merge_key_q[N_REGION_CANDS];

  always_comb begin
    for (int unsigned p = 0; p < N_OUT; p++) begin
      list_key[p] = {list_cand[p].pt, ~list_region[p], ~list_slot[p]};
    end
    for (int unsigned j = 0; j < N_REGION_CANDS; j++) begin
      merge_key[j] = {merge_cand[j].pt, ~merge_region, ~merge_slot[j]};
    end
  end

  always_ff @(posedge clk) begin
    if (merge_start) begin
      for (int unsigned p = 0; p < N_OUT; p++) begin
        logic [RANK_W-1:0] rank;
        rank = RANK_W'(p);
        for (int unsigned j = 0; j < N_REGION_CANDS; j++) begin
          rank = rank + RANK_W'(merge_cand[j].valid && merge_key[j] > list_key[p]);
        end
        list_kept_q[p] <= !merge_first && list_cand[p].valid && rank < RANK_W'(N_OUT);
        list_rank_q[p] <= rank;
        list_key_q[p]  <= list_key[p];
      end
      for (int unsigned j = 0; j < N_REGION_CANDS; j++) begin
        logic [RANK_W-1:0] rank;
        rank = '0;
        for (int unsigned p = 0; p < N_OUT; p++) begin
          rank = rank + RANK_W'(!merge_first && list_cand[p].valid && list_key[p] > merge_key[j]);
        end
        for (int unsigned k = 0; k < N_REGION_CANDS; k++) begin
          rank = rank + RANK_W'(merge_cand[k].valid && merge_key[k] > merge_key[j]);
        end
        merge_kept_q[j] <= merge_cand[j].valid && rank < RANK_W'(N_OUT);
        merge_rank_q[j] <= rank;
        merge_key_q[j]  <= merge_key[j];
      end
    end
  end

  for (genvar p = 0; p < N_OUT; p++) begin : g_list_kept
    a_list_kept :
    assert property (@(posedge clk) disable iff (rst) settled_q[MERGE_LAT-1] && $past(
        merge_start, MERGE_LAT
    ) && list_kept_q[p] |-> list_cand[list_rank_q[p][PLACE_W-1:0]].valid &&
        list_key[list_rank_q[p][PLACE_W-1:0]] == list_key_q[p]);
  end

  for (genvar j = 0; j < N_REGION_CANDS; j++) begin : g_merge_kept
    a_merge_kept :
    assert property (@(posedge clk) disable iff (rst) settled_q[MERGE_LAT-1] && $past(
        merge_start, MERGE_LAT
    ) && merge_kept_q[j] |-> list_cand[merge_rank_q[j][PLACE_W-1:0]].valid &&
        list_key[merge_rank_q[j][PLACE_W-1:0]] == merge_key_q[j]);
  end

  // Region order: pT down, then slot up, kept entries first
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar k = 0; k + 1 < N_REGION_CANDS; k++) begin : g_rank
      a_rank_order :
      assert property (@(posedge clk) disable iff (rst) rank_valid[l] && rank_cand[l][k+1].valid |->
          rank_cand[l][k].valid && {rank_cand[l][k].pt, ~rank_slot[l][k]} > {rank_cand[l][k+1].pt, ~rank_slot[l][k+1]});
    end
  end

  // One merge at a time
  a_launch_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(launch));

  a_merge_spacing :
  assert property (@(posedge clk) disable iff (rst) merge_start && settled_q[1] |-> !$past(
      merge_start, 1
  ) && !$past(
      merge_start, 2
  ));

  // The next event must not touch the list or the sums before they have been read
  a_list_read_first :
  assert property (@(posedge clk) disable iff (rst) merge_start && merge_first |-> ~|finish_q[READ_AT-1:0]);

  // Hand-over exactly SORT_LAT - 1 cycles after the last record
  logic [HANDOVER_AT-1:0] complete_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      complete_q <= '0;
    end else begin
      complete_q <= {complete_q[HANDOVER_AT-2:0], event_complete};
    end
  end

  a_handover :
  assert property (@(posedge clk) disable iff (rst) sorted_valid == complete_q[HANDOVER_AT-1]);

  a_event_spacing :
  assert property (@(posedge clk) disable iff (rst) event_complete |-> ~|finish_q);

endmodule

bind dpf_sorter dpf_sorter_chk #(
    .LANES(LANES),
    .SLOT_W(SLOT_W),
    .HANDOVER_AT(HANDOVER_AT),
    .READ_AT(READ_AT)
) u_dpf_sorter_chk (
    .clk(clk),
    .rst(rst),
    .event_complete(event_complete),
    .sorted_valid(sorted.valid),
    .finish_q(finish_q),
    .rank_valid(rank_valid),
    .rank_cand(rank_cand),
    .rank_slot(rank_slot),
    .launch(launch),
    .merge_start(merge_start),
    .merge_first(merge_first),
    .merge_region(merge_region),
    .merge_cand(rank_cand[merge_lane]),
    .merge_slot(rank_slot[merge_lane]),
    .list_cand(list_cand),
    .list_region(list_region),
    .list_slot(u_merge.list_slot)
);
