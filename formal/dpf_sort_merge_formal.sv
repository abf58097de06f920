// Formal wrapper of dpf_sort_merge
module dpf_sort_merge_formal
  import dpf_pkg::*;
#(
    parameter int unsigned PT_BITS = 2,
    parameter int unsigned IN_USED = 4
) (
    input logic clk,
    input logic rst,
    input logic start,
    input logic first,
    input logic [N_REGION_CANDS-1:0] in_valid,
    input logic [N_REGION_CANDS-1:0][PT_BITS-1:0] in_pt
);

  localparam int unsigned SLOT_W = 6;
  localparam int unsigned COUNT_W = 8;

  dpf_cand_t in_cand[N_REGION_CANDS];
  logic [SLOT_W-1:0] in_slot[N_REGION_CANDS];
  logic [REGION_W-1:0] in_region;
  dpf_cand_t list_cand[N_OUT];
  logic [REGION_W-1:0] list_region[N_OUT];
  logic started;

  // A ranked region: valid entries first, pT descending, slot j in place j
  // Only the first IN_USED places can be valid, which keeps each BMC step small.
  for (genvar j = 0; j < N_REGION_CANDS; j++) begin : g_in
    always_comb begin
      in_cand[j] = '0;
      in_cand[j].valid = (j < IN_USED) && in_valid[j];
      in_cand[j].pt = PT_W'(in_pt[j]);
      in_slot[j] = SLOT_W'(j);
    end
  end

  dpf_sort_merge #(
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .start(start),
      .first(first),
      .in_region(in_region),
      .in_cand(in_cand),
      .in_slot(in_slot),
      .list_cand(list_cand),
      .list_region(list_region)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Environment
  // Merges are three cycles apart at least and hold their input, and each merge of an event takes the next region.
  logic [1:0] wait_count;
  logic [N_REGION_CANDS-1:0] held_valid;
  logic [N_REGION_CANDS-1:0][PT_BITS-1:0] held_pt;
  logic opened;

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_count <= '0;
      opened <= 1'b0;
      in_region <= '0;
    end else begin
      if (start) begin
        wait_count <= 2'd2;
        held_valid <= in_valid;
        held_pt <= in_pt;
        opened <= 1'b1;
      end else if (wait_count != '0) begin
        wait_count <= wait_count - 1'b1;
      end
      if (start) in_region <= first ? REGION_W'(1) : in_region + 1'b1;
    end
  end

  always_comb begin
    if (!started) assume (rst);
    if (start && !opened) assume (first);
    if (start && first) assume (in_region == '0 || opened);
    if (wait_count != '0) assume (!start && in_valid == held_valid && in_pt == held_pt);
    if (start && !first) assume (in_region != '1);
    for (int j = 1; j < N_REGION_CANDS; j++) begin
      if (in_cand[j].valid) assume (in_cand[j-1].valid && in_pt[j-1] >= in_pt[j]);
    end
  end

  // Reference size
  logic [COUNT_W-1:0] list_count;
  logic [COUNT_W-1:0] in_count;
  logic [COUNT_W-1:0] expected_count;
  logic [COUNT_W-1:0] base;

  always_comb begin
    list_count = '0;
    in_count = '0;
    for (int i = 0; i < N_OUT; i++) list_count += COUNT_W'(list_cand[i].valid);
    for (int j = 0; j < N_REGION_CANDS; j++) in_count += COUNT_W'(in_cand[j].valid);
    base = first ? '0 : list_count;
  end

  always_ff @(posedge clk) begin
    if (rst) expected_count <= '0;
    else if (start)
      expected_count <= (base + in_count > COUNT_W'(N_OUT)) ? COUNT_W'(N_OUT) : base + in_count;
  end

  // Properties
  always_comb begin
    if (started && !rst && wait_count == '0) begin
      assert (list_count == expected_count);
      for (int i = 1; i < N_OUT; i++) begin
        if (list_cand[i].valid) begin
          assert (list_cand[i-1].valid);
          assert (list_cand[i-1].pt > list_cand[i].pt ||
                  (list_cand[i-1].pt == list_cand[i].pt && list_region[i-1] <= list_region[i]));
        end
      end
    end
  end

endmodule
