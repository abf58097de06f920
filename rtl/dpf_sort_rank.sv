// Per-region ranking of one lane's candidates.
// We zero every candidate that cannot be output (invalid, halo or removed) and sort the record, padded to a power of
// two, with a bitonic network on {eligible, pT, inverted slot}, so equal pT puts the lower slot first. The network is
// registered every three comparator levels and only its first 32 outputs are used, so synthesis drops the lower half
// of the last merge. The objects behind the kept, truncated and halo candidates are summed on the way.
module dpf_sort_rank
  import dpf_pkg::*;
#(
    parameter  int unsigned N_CAND  = 56,
    parameter  int unsigned N_KEEP  = N_REGION_CANDS,
    parameter  int unsigned LATENCY = 8,
    localparam int unsigned SLOT_W  = $clog2(N_CAND)
) (
    input logic clk,
    input logic rst,

    input logic in_valid,
    input dpf_cand_t in_cand[N_CAND],

    output logic out_valid,
    output dpf_cand_t out_cand[N_KEEP],
    output logic [SLOT_W-1:0] out_slot[N_KEEP],
    output logic [COUNT_W-1:0] out_region_trunc,
    output logic [COUNT_W-1:0] out_kept_nobj,
    output logic [COUNT_W-1:0] out_boundary
);

  localparam int unsigned LOG_P = $clog2(N_CAND);
  localparam int unsigned P = 1 << LOG_P;
  localparam int unsigned LEVELS = LOG_P * (LOG_P + 1) / 2;
  localparam int unsigned STAGE_LEVELS = 3;
  localparam int unsigned STAGES = (LEVELS + STAGE_LEVELS - 1) / STAGE_LEVELS;
  localparam int unsigned LAST_MERGE = LEVELS - LOG_P;

  typedef struct packed {
    dpf_cand_t cand;
    logic [SLOT_W-1:0] slot;
  } entry_t;

  typedef entry_t [P-1:0] net_t;
  typedef logic [P-1:0][COUNT_W-1:0] terms_t;

  // The counts take the kept set from the upper half of the last stage's input, which needs the first level of the
  // last merge to lie in an earlier stage and the kept set to be exactly half the network.
  if (P != 2 * N_KEEP || LAST_MERGE >= STAGE_LEVELS * (STAGES - 1)) begin : gen_size_check
    $error("dpf_sort_rank: N_CAND must be %0d to %0d", N_KEEP + 1, 2 * N_KEEP);
  end
  if (LATENCY != STAGES + 1) begin : gen_latency_check
    $error("dpf_sort_rank: the network takes %0d cycles, not LATENCY", STAGES + 1);
  end

  function automatic logic [SLOT_W+PT_W:0] sort_key(input entry_t entry);
    return {entry.cand.valid, entry.cand.pt, ~entry.slot};
  endfunction

  // Network levels from first up to but not including last, highest key first
  function automatic net_t sort_levels(input net_t data, input int first, input int last);
    int level;
    level = 0;
    for (int block_log = 1; block_log <= int'(LOG_P); block_log++) begin
      for (int span_log = block_log - 1; span_log >= 0; span_log--) begin
        if (level >= first && level < last) begin
          for (int i = 0; i < int'(P); i++) begin
            int partner;
            partner = i ^ (1 << span_log);
            if (partner > i) begin
              logic descending;
              logic swap;
              descending = ((i >> block_log) & 1) == 0;
              swap = descending ? sort_key(data[partner]) > sort_key(data[i]) :
                  sort_key(data[i]) > sort_key(data[partner]);
              if (swap) begin
                entry_t entry;
                entry = data[i];
                data[i] = data[partner];
                data[partner] = entry;
              end
            end
          end
        end
        level++;
      end
    end
    return data;
  endfunction

  // Balanced adder tree
  function automatic logic [COUNT_W-1:0] tree_sum(input terms_t terms);
    for (int width = int'(P) / 2; width > 0; width /= 2) begin
      for (int i = 0; i < width; i++) begin
        terms[i] = terms[2*i] + terms[2*i+1];
      end
    end
    return terms[0];
  endfunction

  // Objects of one half of the network
  function automatic terms_t half_nobj(input net_t data, input int upper);
    terms_t terms;
    terms = '0;
    for (int i = 0; i < int'(P) / 2; i++) begin
      terms[i] = COUNT_W'(data[upper*int'(P)/2+i].cand.nobj);
    end
    return terms;
  endfunction

  logic [STAGES-1:0] stage_valid;
  net_t [STAGES-1:0] net_q;
  logic [N_CAND-1:0][1:0] halo_nobj_q;
  logic [STAGES-1:1][COUNT_W-1:0] boundary_q;

  // Control
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
      out_valid   <= stage_valid[STAGES-1];
    end
  end

  // Capture, padding entries stay zero
  always_ff @(posedge clk) begin
    if (in_valid) begin
      net_q[0] <= '0;
      for (int i = 0; i < int'(N_CAND); i++) begin
        if (in_cand[i].valid && !in_cand[i].halo && !in_cand[i].removed) begin
          net_q[0][i].cand <= in_cand[i];
          net_q[0][i].slot <= SLOT_W'(i);
        end
        halo_nobj_q[i] <= (in_cand[i].valid && in_cand[i].halo) ? in_cand[i].nobj : '0;
      end
    end
  end

  // Network stages
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int FIRST = STAGE_LEVELS * s;
    localparam int LAST = (FIRST + STAGE_LEVELS < LEVELS) ? FIRST + STAGE_LEVELS : LEVELS;

    logic [COUNT_W-1:0] boundary;

    if (s == 0) begin : g_first
      always_comb begin
        terms_t terms;
        terms = '0;
        for (int i = 0; i < int'(N_CAND); i++) begin
          terms[i] = COUNT_W'(halo_nobj_q[i]);
        end
        boundary = tree_sum(terms);
      end
    end else begin : g_later
      assign boundary = boundary_q[s];
    end

    if (s + 1 < STAGES) begin : g_inner
      always_ff @(posedge clk) begin
        if (stage_valid[s]) begin
          net_q[s+1] <= sort_levels(net_q[s], FIRST, LAST);
          boundary_q[s+1] <= boundary;
        end
      end
    end else begin : g_last
      // Halo and removed are already clear, because those candidates were zeroed at capture
      always_ff @(posedge clk) begin
        if (stage_valid[s]) begin
          net_t data;
          data = sort_levels(net_q[s], FIRST, LAST);
          for (int k = 0; k < int'(N_KEEP); k++) begin
            out_cand[k] <= data[k].cand;
            out_slot[k] <= data[k].slot;
          end
          out_kept_nobj <= tree_sum(half_nobj(net_q[s], 0));
          out_region_trunc <= tree_sum(half_nobj(net_q[s], 1));
          out_boundary <= boundary;
        end
      end
    end
  end

endmodule
