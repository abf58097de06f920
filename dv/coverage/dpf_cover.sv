// Test plan cover points of the top level
module dpf_cover
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,
    input logic out_valid,
    input logic out_first,
    input logic out_last,
    input logic [63:0] out_data,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic slot_start,
    input logic orbit_pre,
    input logic active_bank,
    input logic [7:0] epoch,
    input logic [N_LINKS-1:0][N_REGIONS-1:0] home,
    input logic [N_LINKS-1:0][N_REGIONS-1:0] halo,
    input logic fill_bank,
    input dpf_robj_t trk_entries[2][N_REGIONS][N_TRK],
    input dpf_robj_t had_entries[2][N_REGIONS][N_HAD],
    input dpf_robj_t em_entries[2][N_REGIONS][N_EM],
    input dpf_robj_t mu_entries[2][N_REGIONS][N_MU],
    input logic event_done,
    input logic [COUNT_W-1:0] boundary
);

  logic [6:0] word_index;
  logic in_frame;
  logic last_seen;
  logic [7:0] epoch_q;
  logic core_q;
  logic access;
  logic commit_request;
  logic trailer;
  logic [4:0] short_flags;
  logic [4:0] long_flags;
  logic [4:0] misaligned_flags;

  // Frame position
  always_ff @(posedge clk) begin
    if (rst_core) begin
      word_index <= '0;
      in_frame <= 1'b0;
      last_seen <= 1'b0;
    end else begin
      last_seen <= out_valid && out_last;
      if (out_valid && out_last) begin
        in_frame <= 1'b0;
        word_index <= '0;
      end else if (out_valid) begin
        in_frame <= 1'b1;
        word_index <= out_first ? 7'd1 : word_index + 7'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    epoch_q <= epoch;
    core_q <= rst_core;
  end

  assign trailer = out_valid && !out_first && word_index == 7'd64;
  for (genvar l = 0; l < 5; l++) begin : g_flags
    assign short_flags[l] = out_data[36+3*l];
    assign long_flags[l] = out_data[37+3*l];
    assign misaligned_flags[l] = out_data[38+3*l];
  end

  // Home object arriving at a full list that ends in a halo object
  function automatic logic halo_last(input dpf_robj_t item);
    return item.valid && !item.home;
  endfunction

  logic evict;

  always_comb begin
    evict = 1'b0;
    for (int r = 0; r < N_REGIONS; r++) begin
      evict |= (home[0][r] || home[LINK_TRK1][r]) && halo_last(trk_entries[fill_bank][r][N_TRK-1]);
      evict |= home[LINK_HAD][r] && halo_last(had_entries[fill_bank][r][N_HAD-1]);
      evict |= home[LINK_EM][r] && halo_last(em_entries[fill_bank][r][N_EM-1]);
      evict |= home[LINK_MU][r] && halo_last(mu_entries[fill_bank][r][N_MU-1]);
    end
  end

  // APB requests
  assign access = psel && penable && pready;
  assign commit_request = access && pwrite && paddr == 12'h00C && pwdata[0] && pstrb[0];

  // Commits
  c_commit_applied :
  cover property (@(posedge clk) !rst_core && !core_q && epoch != epoch_q);
  c_commit_requested_near_orbit :
  cover property (@(posedge clk) commit_request && !pslverr && orbit_pre);
  c_commit_refused :
  cover property (@(posedge clk) commit_request && pslverr);
  c_commit_rejected :
  cover property (@(posedge clk) access && !pwrite && !pslverr &&
                  ((paddr == 12'h010 && prdata[6]) || (paddr == 12'h020 && prdata[1])));
  c_bank_b_active :
  cover property (@(posedge clk) !rst_core && active_bank);

  // Trailer flags
  c_short_flag :
  cover property (@(posedge clk) trailer && |short_flags);
  c_long_flag :
  cover property (@(posedge clk) trailer && |long_flags);
  c_misaligned_flag :
  cover property (@(posedge clk) trailer && |misaligned_flags);
  c_timing_flag :
  cover property (@(posedge clk) trailer && out_data[51]);
  c_lost_count :
  cover property (@(posedge clk) trailer && out_data[61:52] != '0);
  c_id_not_learned :
  cover property (@(posedge clk) trailer && !out_data[62]);

  // Region boundaries
  c_halo_had :
  cover property (@(posedge clk) !rst_core && halo[LINK_HAD] != '0);
  c_halo_em :
  cover property (@(posedge clk) !rst_core && halo[LINK_EM] != '0);
  c_halo_mu :
  cover property (@(posedge clk) !rst_core && halo[LINK_MU] != '0);
  c_home_evicts_halo :
  cover property (@(posedge clk) !rst_core && evict);
  c_boundary_count :
  cover property (@(posedge clk) !rst_core && event_done && boundary != '0);

  // Frames and resets
  c_back_to_back :
  cover property (@(posedge clk) last_seen && out_valid && out_first);
  c_core_reset_in_frame :
  cover property (@(posedge clk) rst_core && in_frame);
  c_core_reset_at_slot :
  cover property (@(posedge clk) rst_core && slot_start);
  c_apb_reset_with_core :
  cover property (@(posedge clk) rst_apb && !rst_core);

endmodule

bind dpf_top dpf_cover #(
    .N_REGIONS(N_REGIONS),
    .N_TRK(N_TRK),
    .N_HAD(N_HAD),
    .N_EM(N_EM),
    .N_MU(N_MU)
) u_cover (
    .clk(clk),
    .rst_core(rst_core),
    .rst_apb(rst_apb),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last),
    .out_data(out_data),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .slot_start(tim_bus.slot_start),
    .orbit_pre(tim_bus.orbit_pre),
    .active_bank(cfg_bus.active_bank),
    .epoch(cfg_bus.epoch),
    .home(u_regionizer.home_q),
    .halo(u_regionizer.halo_q),
    .fill_bank(u_regionizer.fill_bank),
    .trk_entries(u_regionizer.trk_entries),
    .had_entries(u_regionizer.had_entries),
    .em_entries(u_regionizer.em_entries),
    .mu_entries(u_regionizer.mu_entries),
    .event_done(stat_bus.event_done),
    .boundary(stat_bus.causes.boundary)
);
