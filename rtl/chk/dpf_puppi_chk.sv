// Assertions of the pile-up weighting lane
module dpf_puppi_chk
  import dpf_pkg::*;
#(
    parameter int unsigned N_TRK  = 24,
    parameter int unsigned N_HAD  = 16,
    parameter int unsigned N_EM   = 12,
    parameter int unsigned N_MU   = 4,
    parameter int unsigned N_CAND = N_TRK + N_HAD + N_EM + N_MU
) (
    input logic clk,
    input logic rst,
    input dpf_cfg_t cfg_bank[2],

    input logic in_valid,
    input logic in_last,
    input logic [REGION_W-1:0] in_region,
    input dpf_tag_t in_tag,
    input dpf_cand_t in_cand[N_CAND],
    input logic [COUNT_W-1:0] in_trunc,

    input logic out_valid,
    input logic out_last,
    input logic [REGION_W-1:0] out_region,
    input dpf_tag_t out_tag,
    input dpf_cand_t out_cand[N_CAND],
    input logic [COUNT_W-1:0] out_trunc,
    input logic [COUNT_W-1:0] out_pileup
);

  localparam int unsigned N_NEU = N_HAD + N_EM;
  localparam logic [WEIGHT_W-1:0] UNITY = WEIGHT_W'(256);

  localparam int unsigned LAST = PUPPI_LAT - 1;

  logic [1:0] weights_at_most_unity;
  logic [COUNT_W-1:0] removed_objects;

  logic [LAST:0] past_valid;
  logic past_last[PUPPI_LAT];
  logic [REGION_W-1:0] past_region[PUPPI_LAT];
  dpf_tag_t past_tag[PUPPI_LAT];
  logic [COUNT_W-1:0] past_trunc[PUPPI_LAT];
  dpf_cand_t past_cand[PUPPI_LAT][N_CAND];

  // Input records delayed by PUPPI_LAT
  always_ff @(posedge clk) begin
    if (rst) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[LAST-1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    past_last[0] <= in_last;
    past_region[0] <= in_region;
    past_tag[0] <= in_tag;
    past_trunc[0] <= in_trunc;
    past_cand[0] <= in_cand;
    for (int d = 1; d < PUPPI_LAT; d++) begin
      past_last[d] <= past_last[d-1];
      past_region[d] <= past_region[d-1];
      past_tag[d] <= past_tag[d-1];
      past_trunc[d] <= past_trunc[d-1];
      past_cand[d] <= past_cand[d-1];
    end
  end

  // The pT bound is checked only for banks without a weight above 256, because such a weight raises pT
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      weights_at_most_unity[b] = 1'b1;
      for (int i = 0; i < WEIGHT_ENTRIES; i++) begin
        if (cfg_bank[b].weight[i] > UNITY) weights_at_most_unity[b] = 1'b0;
      end
    end
  end

  always_comb begin
    removed_objects = '0;
    for (int c = 0; c < N_CAND; c++) begin
      if (out_cand[c].valid && out_cand[c].removed && !out_cand[c].halo) begin
        removed_objects = removed_objects + COUNT_W'(out_cand[c].nobj);
      end
    end
  end

  // Record spacing and latency
  a_in_spacing :
  assert property (@(posedge clk) disable iff (rst) in_valid |=> !in_valid [* REGION_SLOT - 1]);

  a_latency :
  assert property (@(posedge clk) disable iff (rst) out_valid == past_valid[LAST]);

  a_record_fields :
  assert property (@(posedge clk) disable iff (rst) out_valid |->
      out_last == past_last[LAST] && out_region == past_region[LAST] && out_tag == past_tag[LAST] &&
      out_trunc == past_trunc[LAST]);

  // Removals counted
  a_pileup_count :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> out_pileup == removed_objects);

  for (genvar c = 0; c < N_CAND; c++) begin : gen_cand
    dpf_cand_t out_kept;
    dpf_cand_t in_kept;

    // Fields that pass unchanged
    always_comb begin
      out_kept = out_cand[c];
      in_kept  = past_cand[LAST][c];
      if (c < N_TRK + N_NEU) begin
        out_kept.removed = 1'b0;
        in_kept.removed  = 1'b0;
      end
      if (c >= N_TRK && c < N_TRK + N_NEU) begin
        out_kept.pt = '0;
        in_kept.pt  = '0;
      end
    end

    a_fields :
    assert property (@(posedge clk) disable iff (rst) out_valid |-> out_kept == in_kept);

    if (c >= N_TRK && c < N_TRK + N_NEU) begin : gen_neutral
      logic neutral;
      assign neutral = out_cand[c].valid && (out_cand[c].ctype == CT_PHOTON || out_cand[c].ctype == CT_NEUTRAL);

      a_weighted_pt :
      assert property (@(posedge clk) disable iff (rst) out_valid && neutral && weights_at_most_unity[out_tag.bank]
          |-> out_cand[c].pt <= past_cand[LAST][c].pt);
    end
  end

endmodule

bind dpf_puppi_lane dpf_puppi_chk #(
    .N_TRK(N_TRK),
    .N_HAD(N_HAD),
    .N_EM (N_EM),
    .N_MU (N_MU)
) u_puppi_chk (
    .clk(clk),
    .rst(rst),
    .cfg_bank(cfg_bank),
    .in_valid(in_valid),
    .in_last(in_last),
    .in_region(in_region),
    .in_tag(in_tag),
    .in_cand(in_cand),
    .in_trunc(in_trunc),
    .out_valid(out_valid),
    .out_last(out_last),
    .out_region(out_region),
    .out_tag(out_tag),
    .out_cand(out_cand),
    .out_trunc(out_trunc),
    .out_pileup(out_pileup)
);
