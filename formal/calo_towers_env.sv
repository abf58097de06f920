// Lane sequence of the event builder, and the towers unit behind it, for the mutant proofs
module calo_towers_env
  import dpf_base_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic start,
    output logic first,
    output logic last,
    output logic [5:0] index
);

  // This is the aligned readout sequence of dpf_event_builder, which dpf_event_builder_chk asserts in simulation
  // (a_first_to_last, a_index_step, a_last_index). A start is taken only while idle, because the builder's
  // sequence always runs on to index 63 before the next first.
  logic active_q;
  logic [5:0] index_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else if (start && !active_q) begin
      active_q <= 1'b1;
      index_q  <= '0;
    end else if (active_q) begin
      active_q <= index_q != 6'(MAX_LINK_OBJ - 1);
      index_q  <= index_q + 1'b1;
    end
  end

  assign first = active_q && index_q == '0;
  assign last  = active_q && index_q == 6'(MAX_LINK_OBJ - 1);
  assign index = index_q;

  // Index 0 while idle, which rules out unreachable start states for the induction
  always_comb begin
    if (!active_q) assert (index_q == '0);
  end

endmodule

module calo_towers_harness
  import dpf_calo_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic start,
    input logic [CALO_LINKS-1:0] lane_valid,
    input logic [CALO_LINKS-1:0][63:0] lane_word,
    input logic lane_bank,
    input dpf_calo_cfg_t [1:0] cfg_bank,

    output logic row_valid,
    output dpf_calo_row_t row,
    output logic counts_valid,
    output logic [TOWER_COUNT_W-1:0] masked,
    output logic [TOWER_COUNT_W-1:0] saturated,
    output logic [2*TOWER_COUNT_W-1:0] count_sums
);

  dpf_lane_if #(.LINKS(CALO_LINKS)) lanes ();
  dpf_calo_cfg_if cfg ();
  dpf_calo_row_if rows ();

  calo_towers_env u_env (
      .clk(clk),
      .rst(rst),
      .start(start),
      .first(lanes.first),
      .last(lanes.last),
      .index(lanes.index)
  );

  // Lane data, lane bank and configuration are free, and the towers unit reads no other tag field
  assign lanes.valid = lane_valid;
  assign lanes.word  = lane_word;
  assign lanes.bank  = lane_bank;
  assign cfg.bank    = cfg_bank;

  dpf_calo_towers u_towers (
      .clk  (clk),
      .rst  (rst),
      .lanes(lanes),
      .cfg  (cfg),
      .rows (rows)
  );

  assign row_valid    = rows.valid;
  assign row          = rows.row;
  assign counts_valid = rows.counts_valid;
  assign masked       = rows.masked;
  assign saturated    = rows.saturated;

  // Count sums in the cycles that add to them
  // A word taken while idle leaves its count in these sums until word 0 clears them, so they are compared only
  // here. This keeps a difference from an unreachable start state from hiding until index 63.
  assign count_sums = (u_towers.count_valid_q && !u_towers.count_first_q) ?
      {u_towers.masked_sum_q, u_towers.saturated_sum_q} : '0;

endmodule
