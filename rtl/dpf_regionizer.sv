// Sorts the objects of an event into the regions of the sector and hands each region to its lane.
// Every object gets its home and halo regions in the lane cycle and is inserted into the per-region top-K sorters
// one cycle later. There are two banks of sorters. One fills with the current event while the lanes read the
// previous event out of the other, one region every 11 cycles per lane.
module dpf_regionizer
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
    dpf_lane_if.sink lanes,
    dpf_cfg_if.sink cfg,
    dpf_region_if.source regions
);

  localparam int unsigned LANES = dpf_lanes(N_REGIONS);
  localparam int unsigned LR = dpf_lane_regions(N_REGIONS);
  localparam int unsigned STEP_W = $clog2(REGION_SLOT);
  localparam int unsigned INDEX_W = $clog2(LR + 1);

  logic first_q;
  logic last_q;
  logic [N_LINKS-1:0] valid_q;
  dpf_obj_t [N_LINKS-1:0] obj_q;
  logic [N_LINKS-1:0][N_REGIONS-1:0] home_q;
  logic [N_LINKS-1:0][N_REGIONS-1:0] halo_q;

  logic fill_bank;
  logic read_bank;
  logic [1:0] clear_bank;
  logic [1:0] insert_bank;

  dpf_robj_t trk_entries[2][N_REGIONS][N_TRK];
  dpf_robj_t had_entries[2][N_REGIONS][N_HAD];
  dpf_robj_t em_entries[2][N_REGIONS][N_EM];
  dpf_robj_t mu_entries[2][N_REGIONS][N_MU];

  logic [4:0] lost_home[2][N_REGIONS];
  logic [N_LINKS-1:0] homeless;
  logic [COUNT_W-1:0] trunc_count[N_REGIONS];
  logic [COUNT_W-1:0] outside_count;
  dpf_tag_t tag_last;

  logic snapshot;
  logic [COUNT_W-1:0] trunc_snap[N_REGIONS];
  dpf_tag_t tag_snap;

  logic read_active;
  logic [STEP_W-1:0] read_step;
  logic [INDEX_W-1:0] read_index;
  logic read_load;

  // Entry offered to one region, home or halo
  function automatic dpf_robj_t region_item(input logic enable, input logic valid, input logic home, input logic halo,
                                            input dpf_obj_t obj);
    dpf_robj_t item;
    item.valid = enable && valid && (home || halo);
    item.home  = home;
    item.obj   = obj;
    return item;
  endfunction

  // Routing stage
  dpf_region_route #(
      .N_REGIONS(N_REGIONS)
  ) u_route (
      .clk(clk),
      .rst(rst),
      .lanes(lanes),
      .cfg(cfg),
      .first_q(first_q),
      .last_q(last_q),
      .valid_q(valid_q),
      .obj_q(obj_q),
      .home_q(home_q),
      .halo_q(halo_q)
  );

  // Bank selection
  // The bank that takes the new event is cleared in the cycle of lanes.first, one cycle ahead of its first insert.
  always_ff @(posedge clk) begin
    if (rst) begin
      fill_bank <= 1'b0;
    end else if (lanes.first) begin
      fill_bank <= !fill_bank;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      clear_bank[b]  = lanes.first && (b != int'(fill_bank));
      insert_bank[b] = (b == int'(fill_bank));
    end
  end

  // Sorters per bank and region
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar r = 0; r < N_REGIONS; r++) begin : g_region
      dpf_robj_t [1:0] trk_insert;
      dpf_robj_t [0:0] had_insert;
      dpf_robj_t [0:0] em_insert;
      dpf_robj_t [0:0] mu_insert;

      always_comb begin
        for (int l = 0; l <= LINK_TRK1; l++) begin
          trk_insert[l] = region_item(insert_bank[b], valid_q[l], home_q[l][r], halo_q[l][r], obj_q[l]);
        end
        had_insert[0] =
            region_item(insert_bank[b], valid_q[LINK_HAD], home_q[LINK_HAD][r], halo_q[LINK_HAD][r], obj_q[LINK_HAD]);
        em_insert[0] =
            region_item(insert_bank[b], valid_q[LINK_EM], home_q[LINK_EM][r], halo_q[LINK_EM][r], obj_q[LINK_EM]);
        mu_insert[0] =
            region_item(insert_bank[b], valid_q[LINK_MU], home_q[LINK_MU][r], halo_q[LINK_MU][r], obj_q[LINK_MU]);
      end

      dpf_region_sorter #(
          .DEPTH  (N_TRK),
          .INSERTS(2)
      ) u_trk (
          .clk(clk),
          .rst(rst),
          .clear(clear_bank[b]),
          .insert_item(trk_insert),
          .entries(trk_entries[b][r]),
          .lost_home(lost_home[b][r][1:0])
      );

      dpf_region_sorter #(
          .DEPTH  (N_HAD),
          .INSERTS(1)
      ) u_had (
          .clk(clk),
          .rst(rst),
          .clear(clear_bank[b]),
          .insert_item(had_insert),
          .entries(had_entries[b][r]),
          .lost_home(lost_home[b][r][2])
      );

      dpf_region_sorter #(
          .DEPTH  (N_EM),
          .INSERTS(1)
      ) u_em (
          .clk(clk),
          .rst(rst),
          .clear(clear_bank[b]),
          .insert_item(em_insert),
          .entries(em_entries[b][r]),
          .lost_home(lost_home[b][r][3])
      );

      dpf_region_sorter #(
          .DEPTH  (N_MU),
          .INSERTS(1)
      ) u_mu (
          .clk(clk),
          .rst(rst),
          .clear(clear_bank[b]),
          .insert_item(mu_insert),
          .entries(mu_entries[b][r]),
          .lost_home(lost_home[b][r][4])
      );
    end
  end

  // Outside and truncation counts
  // Only the filling bank takes inserts, so the other bank never reports a lost object.
  always_comb begin
    for (int l = 0; l < N_LINKS; l++) begin
      homeless[l] = valid_q[l] && home_q[l] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      outside_count <= '0;
      for (int r = 0; r < N_REGIONS; r++) begin
        trunc_count[r] <= '0;
      end
    end else if (first_q || valid_q != '0) begin
      outside_count <= (first_q ? '0 : outside_count) + COUNT_W'($countones(homeless));
      for (int r = 0; r < N_REGIONS; r++) begin
        trunc_count[r] <= (first_q ? '0 : trunc_count[r]) + COUNT_W'($countones(lost_home[0][r] | lost_home[1][r]));
      end
    end
  end

  // Event snapshot
  // Taken the cycle after the last insert, while the counters still hold this event.
  always_ff @(posedge clk) begin
    if (lanes.last) begin
      tag_last <= '{
          event_id: lanes.event_id,
          bx: lanes.bx,
          bank: lanes.bank,
          epoch: lanes.epoch,
          link_flags: lanes.link_flags,
          timing_err: lanes.timing_err,
          id_learned: lanes.id_learned,
          drops: lanes.drops,
          outside: '0
      };
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      snapshot <= 1'b0;
    end else begin
      snapshot <= last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_bank <= 1'b0;
    end else if (snapshot) begin
      read_bank <= fill_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (snapshot) begin
      tag_snap <= tag_last;
      tag_snap.outside <= outside_count;
      trunc_snap <= trunc_count;
    end
  end

  // Read sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      read_active <= 1'b0;
      read_step   <= '0;
      read_index  <= '0;
    end else if (snapshot) begin
      read_active <= 1'b1;
      read_step   <= '0;
      read_index  <= '0;
    end else if (read_active) begin
      if (read_step == STEP_W'(REGION_SLOT - 1)) begin
        read_step  <= '0;
        read_index <= read_index + 1'b1;
      end else begin
        read_step <= read_step + 1'b1;
      end
      if (read_load && read_index == INDEX_W'(LR - 1)) begin
        read_active <= 1'b0;
      end
    end
  end

  assign read_load = read_active && read_step == '0;

  // Region records
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    int unsigned region;
    logic present;
    logic final_region;

    assign region = l + int'(read_index) * LANES;
    assign present = region < N_REGIONS;
    assign final_region = region + LANES >= N_REGIONS;

    always_ff @(posedge clk) begin
      if (rst) begin
        regions.valid[l] <= 1'b0;
        regions.last[l]  <= 1'b0;
      end else begin
        regions.valid[l] <= read_load && present;
        regions.last[l]  <= read_load && present && final_region;
      end
    end

    always_ff @(posedge clk) begin
      if (read_load && present) begin
        regions.region[l] <= REGION_W'(region);
        regions.tag[l] <= tag_snap;
        regions.trunc[l] <= trunc_snap[region];
        regions.trk[l] <= trk_entries[read_bank][region];
        regions.had[l] <= had_entries[read_bank][region];
        regions.em[l] <= em_entries[read_bank][region];
        regions.mu[l] <= mu_entries[read_bank][region];
      end
    end
  end

endmodule
