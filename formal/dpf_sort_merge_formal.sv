// Formal wrapper of dpf_sort_merge, read with the reduced package
module dpf_sort_merge_formal
  import dpf_pkg::*;
#(
    parameter int unsigned SLOT_W = 2
) (
    input logic clk,
    input logic rst,
    input logic start,
    input logic first,
    input logic [REGION_W-1:0] region,
    input logic [N_REGION_CANDS-1:0] in_valid,
    input logic [N_REGION_CANDS-1:0][PT_W-1:0] in_pt,
    input logic [N_REGION_CANDS-1:0][SLOT_W-1:0] in_slot_free,
    input logic [N_REGION_CANDS-1:0] track
);

  localparam int unsigned KEY_W = PT_W + REGION_W + SLOT_W;
  localparam int unsigned COUNT_W = $clog2(N_OUT + N_REGION_CANDS + 1);
  localparam int unsigned LEVELS = $clog2(N_OUT) + 1;
  localparam int unsigned REGIONS = 2 ** REGION_W;

  dpf_cand_t in_cand[N_REGION_CANDS];
  logic [SLOT_W-1:0] in_slot[N_REGION_CANDS];
  dpf_cand_t list_cand[N_OUT];
  logic [REGION_W-1:0] list_region[N_OUT];
  logic started;

  for (genvar j = 0; j < N_REGION_CANDS; j++) begin : g_in
    always_comb begin
      in_cand[j] = '0;
      in_cand[j].valid = in_valid[j];
      in_cand[j].pt = in_pt[j];
      in_slot[j] = in_slot_free[j];
    end
  end

  dpf_sort_merge #(
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .start(start),
      .first(first),
      .in_region(region),
      .in_cand(in_cand),
      .in_slot(in_slot),
      .list_cand(list_cand),
      .list_region(list_region)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Keys
  function automatic logic [KEY_W-1:0] key(input logic [PT_W-1:0] pt, input logic [REGION_W-1:0] number,
                                           input logic [SLOT_W-1:0] slot);
    return {pt, ~number, ~slot};
  endfunction

  logic [KEY_W-1:0] list_key[N_OUT];
  logic [KEY_W-1:0] in_key[N_REGION_CANDS];

  always_comb begin
    for (int i = 0; i < N_OUT; i++) list_key[i] = key(list_cand[i].pt, list_region[i], dut.list_slot[i]);
    for (int j = 0; j < N_REGION_CANDS; j++) in_key[j] = key(in_pt[j], region, in_slot_free[j]);
  end

  // Environment
  // The sorter holds the ranked region and its number for the three cycles of a merge, starts merges three cycles
  // apart, and gives every merge of an event its own region. A ranked region is in strict {pT, ~slot} order.
  logic [1:0] busy;
  logic opened;
  logic [REGIONS-1:0] used;
  logic held_first;
  logic [REGION_W-1:0] held_region;
  logic [N_REGION_CANDS-1:0] held_valid;
  logic [N_REGION_CANDS-1:0][PT_W-1:0] held_pt;
  logic [N_REGION_CANDS-1:0][SLOT_W-1:0] held_slot;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      opened <= 1'b0;
      used <= '0;
    end else begin
      busy <= {busy[0], start};
      if (start) begin
        opened <= 1'b1;
        used <= (first ? '0 : used) | (REGIONS'(1) << region);
      end
    end
    if (start) begin
      held_first <= first;
      held_region <= region;
      held_valid <= in_valid;
      held_pt <= in_pt;
      held_slot <= in_slot_free;
    end
  end

  always_comb begin
    if (!started) assume (rst);
    if (busy != '0) begin
      assume (!start);
      assume (region == held_region && in_valid == held_valid && in_pt == held_pt && in_slot_free == held_slot);
    end
    if (start && !opened) assume (first);
    if (start && !first) assume (!used[region]);
    for (int j = 1; j < N_REGION_CANDS; j++) begin
      if (in_valid[j]) assume (in_valid[j-1] && {in_pt[j-1], ~in_slot_free[j-1]} > {in_pt[j], ~in_slot_free[j]});
    end
  end

  // Reference
  // One incoming entry of an event may be marked. We count the entries of the event that beat it, and it must sit
  // at exactly that place while the count is below N_OUT and be gone after. With the list size this shows that the
  // list holds exactly the N_OUT best entries of the event, each once.
  logic [COUNT_W-1:0] list_count;
  logic [COUNT_W-1:0] in_count;
  logic [COUNT_W-1:0] expected_count;
  logic tracking;
  logic tracked_here;
  logic [KEY_W-1:0] tracked_key;
  logic [REGION_W-1:0] tracked_region;
  logic [COUNT_W-1:0] beaters;
  logic [COUNT_W-1:0] beaters_before;

  function automatic logic [COUNT_W-1:0] saturate(input logic [COUNT_W-1:0] count);
    return (count > COUNT_W'(N_OUT)) ? COUNT_W'(N_OUT) : count;
  endfunction

  always_comb begin
    list_count = '0;
    in_count = '0;
    for (int i = 0; i < N_OUT; i++) list_count += COUNT_W'(list_cand[i].valid);
    for (int j = 0; j < N_REGION_CANDS; j++) in_count += COUNT_W'(in_valid[j]);
  end

  always_comb begin
    if (start) assume ((track & (track - 1'b1)) == '0);
    else assume (track == '0);
    if (tracking && !first) assume (track == '0);
    for (int j = 0; j < N_REGION_CANDS; j++) begin
      if (track[j]) assume (in_valid[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      expected_count <= '0;
      tracking <= 1'b0;
      tracked_here <= 1'b0;
      beaters <= '0;
    end else if (start) begin
      logic [KEY_W-1:0] marked;
      logic [COUNT_W-1:0] ahead;
      expected_count <= saturate((first ? '0 : list_count) + in_count);
      beaters_before <= beaters;
      tracked_here <= track != '0;
      if (track != '0) begin
        marked = '0;
        for (int j = 0; j < N_REGION_CANDS; j++) begin
          if (track[j]) marked = in_key[j];
        end
        ahead = '0;
        for (int i = 0; i < N_OUT; i++) ahead += COUNT_W'(!first && list_cand[i].valid && list_key[i] > marked);
        for (int j = 0; j < N_REGION_CANDS; j++) ahead += COUNT_W'(in_valid[j] && in_key[j] > marked);
        tracking <= 1'b1;
        tracked_key <= marked;
        tracked_region <= region;
        beaters <= saturate(ahead);
      end else if (first) begin
        tracking <= 1'b0;
      end else if (tracking) begin
        ahead = beaters;
        for (int j = 0; j < N_REGION_CANDS; j++) ahead += COUNT_W'(in_valid[j] && in_key[j] > tracked_key);
        beaters <= saturate(ahead);
      end
    end
  end

  logic present;

  always_comb begin
    present = 1'b0;
    for (int i = 0; i < N_OUT; i++) present |= list_cand[i].valid && list_key[i] == tracked_key;
  end

  // Properties, on the settled list
  always_comb begin
    if (started && !rst && busy == '0) begin
      assert (list_count == expected_count);
      if (tracking && beaters < COUNT_W'(N_OUT)) begin
        for (int i = 0; i < N_OUT; i++) begin
          if (COUNT_W'(i) == beaters) assert (list_cand[i].valid && list_key[i] == tracked_key);
        end
      end
      if (tracking && beaters == COUNT_W'(N_OUT)) assert (!present);
    end
    if (started && !rst) begin
      for (int i = 1; i < N_OUT; i++) begin
        if (list_cand[i].valid) assert (list_cand[i-1].valid && list_key[i-1] > list_key[i]);
      end
    end
  end

  // Reachability of a full list and of a dropped entry
  always_comb begin
    if (started && !rst && busy == '0) begin
      cover (tracking && beaters == COUNT_W'(N_OUT) && list_count == COUNT_W'(N_OUT));
      cover (tracking && !tracked_here && beaters == COUNT_W'(N_OUT - 1) && list_count == COUNT_W'(N_OUT));
    end
  end

  // Network of the merge on the held region and the list, for the induction helpers
  // Row l holds the keys after l levels, and row 0 the list. A dead entry has an all-zero key here, while the RTL
  // clears only its valid bit. The live entries take the same places either way, so the helpers compare live keys
  // only. The cuts are those of the RTL.
  localparam int unsigned CUT_1 = (LEVELS + 3) / 3 - 1;
  localparam int unsigned CUT_2 = (2 * LEVELS + 4) / 3 - 1;

  logic [KEY_W:0] network[LEVELS+1][N_OUT];
  logic [KEY_W:0] cut_1_key[N_OUT];
  logic [KEY_W:0] cut_2_key[N_OUT];

  always_comb begin
    for (int i = 0; i < N_OUT; i++) begin
      logic [KEY_W:0] theirs;
      network[0][i] = (list_cand[i].valid && !held_first) ? {1'b1, list_key[i]} : '0;
      theirs = '0;
      for (int j = 0; j < N_REGION_CANDS; j++) begin
        if (j == N_OUT - 1 - i && held_valid[j]) theirs = {1'b1, key(held_pt[j], held_region, held_slot[j])};
      end
      network[1][i] = (network[0][i] > theirs) ? network[0][i] : theirs;
    end
    for (int l = 1; l < LEVELS; l++) begin
      for (int i = 0; i < N_OUT; i++) begin
        logic [KEY_W:0] partner;
        partner = network[l][i^(N_OUT>>l)];
        if ((i & (N_OUT >> l)) == 0) network[l+1][i] = (network[l][i] > partner) ? network[l][i] : partner;
        else network[l+1][i] = (network[l][i] > partner) ? partner : network[l][i];
      end
    end
    for (int i = 0; i < N_OUT; i++) begin
      cut_1_key[i] = dut.cut_1_q[i].cand.valid ?
          {1'b1, key(dut.cut_1_q[i].cand.pt, dut.cut_1_q[i].region, dut.cut_1_q[i].slot)} : '0;
      cut_2_key[i] = dut.cut_2_q[i].cand.valid ?
          {1'b1, key(dut.cut_2_q[i].cand.pt, dut.cut_2_q[i].region, dut.cut_2_q[i].slot)} : '0;
    end
  end

  // Induction helpers
  // The list holds still while a merge runs, and each pipeline register holds the levels before it.
  always_comb begin
    if (started && !rst) begin
      assert (dut.stage_valid == busy);
      assert (beaters <= COUNT_W'(N_OUT));
      if (tracking) assert (used[tracked_region] && tracked_key[SLOT_W+:REGION_W] == ~tracked_region);
      if (busy == '0) begin
        for (int i = 0; i < N_OUT; i++) begin
          if (list_cand[i].valid) assert (used[list_region[i]]);
        end
      end else begin
        assert (expected_count == saturate((held_first ? '0 : list_count) + in_count));
        assert (used[held_region]);
        for (int i = 0; i < N_OUT; i++) begin
          if (list_cand[i].valid && !held_first) assert (used[list_region[i]] && list_region[i] != held_region);
        end
        if (tracked_here) begin
          assert (tracking && tracked_region == held_region);
        end else if (tracking) begin
          assert (!held_first && tracked_region != held_region);
          if (beaters_before < COUNT_W'(N_OUT)) begin
            for (int i = 0; i < N_OUT; i++) begin
              if (COUNT_W'(i) == beaters_before) assert (list_cand[i].valid && list_key[i] == tracked_key);
            end
          end else begin
            assert (!present);
          end
        end
      end
      for (int i = 0; i < N_OUT; i++) begin
        if (busy[0]) assert (cut_1_key[i] == network[CUT_1][i]);
        if (busy[1]) assert (cut_2_key[i] == network[CUT_2][i]);
      end
    end
  end

endmodule
