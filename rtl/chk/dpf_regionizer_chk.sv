// Regionizer assertions
module dpf_regionizer_chk
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst,
    input logic lanes_last,
    input logic [N_LINKS-1:0] valid_q,
    input logic fill_bank,
    input logic read_bank,
    input logic read_active,
    input logic [1:0] clear_bank,
    input dpf_robj_t trk_entries[2][N_REGIONS][N_TRK],
    input dpf_robj_t had_entries[2][N_REGIONS][N_HAD],
    input dpf_robj_t em_entries[2][N_REGIONS][N_EM],
    input dpf_robj_t mu_entries[2][N_REGIONS][N_MU],
    input logic region_valid[LANES],
    input logic region_last[LANES],
    input logic [REGION_W-1:0] region_index[LANES]
);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PT_W:0] key_of(input dpf_robj_t item);
    return {item.home, item.obj.pt};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A reset empties the lists without a clear, so the list checks skip the first cycle after it.
  logic reset_prev;

  always_ff @(posedge clk) reset_prev <= rst;

  // Sorter lists
  // A list is ordered by {home, pT} with its valid entries first, so no halo entry sits ahead of a home entry.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar r = 0; r < N_REGIONS; r++) begin : g_region
      logic [3:0] sorted;
      logic [3:0] home_first;
      logic [3:0][7:0] count;
      logic [3:0][7:0] count_prev;
      logic cleared_prev;

      always_comb begin
        logic [3:0] halo_seen;
        sorted = '1;
        home_first = '1;
        halo_seen = '0;
        count = '0;
        for (int j = 0; j < N_TRK; j++) begin
          count[0] += 8'(trk_entries[b][r][j].valid);
          if (j > 0 && trk_entries[b][r][j].valid) begin
            sorted[0] &= trk_entries[b][r][j-1].valid && key_of(trk_entries[b][r][j-1]) >= key_of(trk_entries[b][r][j]);
          end
          if (trk_entries[b][r][j].valid && trk_entries[b][r][j].home) home_first[0] &= !halo_seen[0];
          halo_seen[0] |= trk_entries[b][r][j].valid && !trk_entries[b][r][j].home;
        end
        for (int j = 0; j < N_HAD; j++) begin
          count[1] += 8'(had_entries[b][r][j].valid);
          if (j > 0 && had_entries[b][r][j].valid) begin
            sorted[1] &= had_entries[b][r][j-1].valid && key_of(had_entries[b][r][j-1]) >= key_of(had_entries[b][r][j]);
          end
          if (had_entries[b][r][j].valid && had_entries[b][r][j].home) home_first[1] &= !halo_seen[1];
          halo_seen[1] |= had_entries[b][r][j].valid && !had_entries[b][r][j].home;
        end
        for (int j = 0; j < N_EM; j++) begin
          count[2] += 8'(em_entries[b][r][j].valid);
          if (j > 0 && em_entries[b][r][j].valid) begin
            sorted[2] &= em_entries[b][r][j-1].valid && key_of(em_entries[b][r][j-1]) >= key_of(em_entries[b][r][j]);
          end
          if (em_entries[b][r][j].valid && em_entries[b][r][j].home) home_first[2] &= !halo_seen[2];
          halo_seen[2] |= em_entries[b][r][j].valid && !em_entries[b][r][j].home;
        end
        for (int j = 0; j < N_MU; j++) begin
          count[3] += 8'(mu_entries[b][r][j].valid);
          if (j > 0 && mu_entries[b][r][j].valid) begin
            sorted[3] &= mu_entries[b][r][j-1].valid && key_of(mu_entries[b][r][j-1]) >= key_of(mu_entries[b][r][j]);
          end
          if (mu_entries[b][r][j].valid && mu_entries[b][r][j].home) home_first[3] &= !halo_seen[3];
          halo_seen[3] |= mu_entries[b][r][j].valid && !mu_entries[b][r][j].home;
        end
      end

      always_ff @(posedge clk) begin
        count_prev   <= count;
        cleared_prev <= clear_bank[b];
      end

      a_sorted :
      assert property (@(posedge clk) disable iff (rst) sorted == '1);
      a_home_first :
      assert property (@(posedge clk) disable iff (rst) home_first == '1);

      // Between clears a list only grows, by at most two tracks or one cluster or muon per cycle
      a_trk_count :
      assert property (@(posedge clk) disable iff (rst)
          reset_prev || cleared_prev || (count[0] >= count_prev[0] && count[0] <= count_prev[0] + 8'd2));
      a_had_count :
      assert property (@(posedge clk) disable iff (rst)
          reset_prev || cleared_prev || (count[1] >= count_prev[1] && count[1] <= count_prev[1] + 8'd1));
      a_em_count :
      assert property (@(posedge clk) disable iff (rst)
          reset_prev || cleared_prev || (count[2] >= count_prev[2] && count[2] <= count_prev[2] + 8'd1));
      a_mu_count :
      assert property (@(posedge clk) disable iff (rst)
          reset_prev || cleared_prev || (count[3] >= count_prev[3] && count[3] <= count_prev[3] + 8'd1));
      a_cleared :
      assert property (@(posedge clk) disable iff (rst) reset_prev || !cleared_prev || count == '0);
    end
  end

  // Banks
  a_read_not_filled :
  assert property (@(posedge clk) disable iff (rst) read_active && valid_q != '0 |-> fill_bank != read_bank);
  a_read_not_cleared :
  assert property (@(posedge clk) disable iff (rst) read_active |-> !clear_bank[read_bank]);

  // Region records
  a_first_record :
  assert property (@(posedge clk) disable iff (rst) lanes_last |-> ##(REGION_READY-1) region_valid[0]);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_spacing :
    assert property (@(posedge clk) disable iff (rst) region_valid[l] |=> !region_valid[l] [* REGION_SLOT - 1]);
    a_last_valid :
    assert property (@(posedge clk) disable iff (rst) region_last[l] |-> region_valid[l]);
    a_region_lane :
    assert property (@(posedge clk) disable iff (rst) region_valid[l] |->
        int'(region_index[l]) < N_REGIONS && int'(region_index[l]) % LANES == l);
  end

endmodule

bind dpf_regionizer dpf_regionizer_chk #(
    .N_REGIONS(N_REGIONS),
    .N_TRK(N_TRK),
    .N_HAD(N_HAD),
    .N_EM(N_EM),
    .N_MU(N_MU),
    .LANES(LANES)
) u_regionizer_chk (
    .clk(clk),
    .rst(rst),
    .lanes_last(lanes.last),
    .valid_q(valid_q),
    .fill_bank(fill_bank),
    .read_bank(read_bank),
    .read_active(read_active),
    .clear_bank(clear_bank),
    .trk_entries(trk_entries),
    .had_entries(had_entries),
    .em_entries(em_entries),
    .mu_entries(mu_entries),
    .region_valid(regions.valid),
    .region_last(regions.last),
    .region_index(regions.region)
);
