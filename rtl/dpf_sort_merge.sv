// Running sector list of one event, merged with one ranked region at a time.
// Both the list and the region are sorted best first, so when we pair list place i with incoming entry N_LIST-1-i
// and keep the better of each pair, we hold the best N_LIST entries as a bitonic sequence. log2(N_LIST) half-cleaner
// stages then sort it, and the network is spread over the MERGE_LAT cycles of a merge. The region is read in the
// cycle of start only, and a merge flagged first starts from an empty list.
module dpf_sort_merge
  import dpf_pkg::*;
#(
    parameter int unsigned SLOT_W = 6,
    parameter int unsigned N_LIST = N_OUT,
    parameter int unsigned N_IN = N_REGION_CANDS,
    localparam int unsigned MERGE_LAT = 3
) (
    input logic clk,
    input logic rst,

    input logic start,
    input logic first,
    input logic [REGION_W-1:0] in_region,
    input dpf_cand_t in_cand[N_IN],
    input logic [SLOT_W-1:0] in_slot[N_IN],

    output dpf_cand_t list_cand[N_LIST],
    output logic [REGION_W-1:0] list_region[N_LIST]
);

  localparam int unsigned KEY_W = 1 + PT_W + REGION_W + SLOT_W;
  localparam int unsigned STAGES = $clog2(N_LIST);
  localparam int unsigned LEVELS = STAGES + 1;

  // First network level of the second and of the third cycle, 2/3/2 levels at the default size
  localparam int unsigned CUT_1 = (LEVELS + 3) / 3 - 1;
  localparam int unsigned CUT_2 = (2 * LEVELS + 4) / 3 - 1;

  if (N_LIST != 2 ** STAGES || N_LIST < 4 || N_IN > N_LIST) begin : gen_size_check
    $error("dpf_sort_merge: N_LIST must be a power of two of at least 4 and N_IN at most N_LIST");
  end

  typedef struct packed {
    dpf_cand_t cand;
    logic [REGION_W-1:0] region;
    logic [SLOT_W-1:0] slot;
  } entry_t;

  // Valid first, then pT, then the lower region, then the lower slot
  function automatic logic [KEY_W-1:0] key_of(input entry_t entry);
    return {entry.cand.valid, entry.cand.pt, ~entry.region, ~entry.slot};
  endfunction

  logic [MERGE_LAT-2:0] stage_valid;
  logic [N_LIST-1:0][SLOT_W-1:0] list_slot;
  entry_t list_entry[N_LIST];
  entry_t in_entry[N_LIST];
  entry_t cut_1_q[N_LIST];
  entry_t cut_2_q[N_LIST];

  // Control
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[MERGE_LAT-3:0], start};
    end
  end

  // Network inputs
  // Only the valid bit of a dead entry is cleared. The live entries come out of the network in the same places
  // whatever the dead ones hold, and the write-back clears every dead place, so we save the gates on the other bits.
  always_comb begin
    for (int unsigned i = 0; i < N_LIST; i++) begin
      list_entry[i].cand = list_cand[i];
      list_entry[i].cand.valid = list_cand[i].valid & ~first;
      list_entry[i].region = list_region[i];
      list_entry[i].slot = list_slot[i];
      in_entry[i] = '0;
    end
    for (int unsigned j = 0; j < N_IN; j++) begin
      in_entry[N_LIST-1-j].cand   = in_cand[j];
      in_entry[N_LIST-1-j].region = in_region;
      in_entry[N_LIST-1-j].slot   = in_slot[j];
    end
  end

  // Network
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    entry_t result[N_LIST];

    if (l == 0) begin : g_best
      always_comb begin
        for (int unsigned i = 0; i < N_LIST; i++) begin
          result[i] = (key_of(list_entry[i]) > key_of(in_entry[i])) ? list_entry[i] : in_entry[i];
        end
      end
    end else begin : g_clean
      localparam int unsigned SPAN = N_LIST >> l;
      entry_t source[N_LIST];

      if (l == CUT_1) begin : g_from_cut_1
        assign source = cut_1_q;
      end else if (l == CUT_2) begin : g_from_cut_2
        assign source = cut_2_q;
      end else begin : g_from_level
        assign source = g_level[l-1].result;
      end

      always_comb begin
        for (int unsigned pair = 0; pair < N_LIST / 2; pair++) begin
          logic [STAGES-1:0] high;
          logic [STAGES-1:0] low;
          high = STAGES'((pair / SPAN) * 2 * SPAN + pair % SPAN);
          low  = high + STAGES'(SPAN);
          if (key_of(source[high]) > key_of(source[low])) begin
            result[high] = source[high];
            result[low]  = source[low];
          end else begin
            result[high] = source[low];
            result[low]  = source[high];
          end
        end
      end
    end
  end

  // Pipeline registers
  always_ff @(posedge clk) begin
    if (start) begin
      cut_1_q <= g_level[CUT_1-1].result;
    end
    if (stage_valid[0]) begin
      cut_2_q <= g_level[CUT_2-1].result;
    end
  end

  // Write-back
  for (genvar p = 0; p < N_LIST; p++) begin : g_place
    always_ff @(posedge clk) begin
      if (rst) begin
        list_cand[p].valid <= 1'b0;
      end else if (stage_valid[1]) begin
        entry_t entry;
        entry = g_level[LEVELS-1].result[p];
        if (!entry.cand.valid) begin
          entry = '0;
        end
        list_cand[p]   <= entry.cand;
        list_region[p] <= entry.region;
        list_slot[p]   <= entry.slot;
      end
    end
  end

endmodule
