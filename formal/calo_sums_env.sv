// Row stream of the jet finder, and the sums unit behind it, for the mutant proofs
module calo_sums_env
  import dpf_calo_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic start,
    output logic row_valid,
    output logic [ROW_SLOT_W-1:0] row_slot
);

  localparam logic [ROW_SLOT_W-1:0] END_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);

  // Row slots 0 to 32 of one event, one every two cycles
  // The towers unit sends them this way and dpf_calo_towers_chk asserts it in simulation (a_slot_spacing,
  // a_slot_stream, a_slot_order). The window and the finder pass them on two cycles later, and a reset clears all
  // three, so the first row after it is slot 0. A new event may start on any idle cycle, which covers the
  // back-to-back events of a running slot clock as well as the gap after a reset.
  logic rows_q;
  logic gap_q;
  logic [ROW_SLOT_W-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      rows_q <= 1'b0;
      gap_q  <= 1'b0;
      slot_q <= '0;
    end else if (!rows_q) begin
      if (start) begin
        rows_q <= 1'b1;
        slot_q <= '0;
      end
    end else if (gap_q) begin
      gap_q <= 1'b0;
    end else if (slot_q == END_SLOT) begin
      rows_q <= 1'b0;
    end else begin
      gap_q  <= 1'b1;
      slot_q <= slot_q + 1'b1;
    end
  end

  assign row_valid = rows_q && !gap_q;
  assign row_slot  = slot_q;

endmodule

module calo_sums_harness
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_CORE = 8
) (
    input logic clk,
    input logic rst,

    input logic start,
    input logic row_live,
    input logic row_bank,
    input logic [N_CORE-1:0][TOTAL_W-1:0] row_total,
    input logic [N_CORE-1:0] row_sat,

    input logic jet_valid,
    input logic jet_kept,
    input logic [63:0] jet_word,
    input logic [ETA_BIN_W-1:0] jet_bin,
    input logic [RING_W-1:0] jet_ring,
    input logic jet_bank,
    input logic event_end,

    input dpf_calo_cfg_t [1:0] cfg_bank,

    output logic ht_valid,
    output logic [63:0] ht_word,
    output logic [63:0] et_word,
    output logic column_sat
);

  dpf_calo_cfg_if cfg ();
  logic row_valid;
  logic [ROW_SLOT_W-1:0] row_slot;

  assign cfg.bank = cfg_bank;

  calo_sums_env u_env (
      .clk(clk),
      .rst(rst),
      .start(start),
      .row_valid(row_valid),
      .row_slot(row_slot)
  );

  // Row data, jet stream, event end and configuration are free
  dpf_calo_sums #(
      .N_CORE(N_CORE)
  ) u_sums (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .row_valid(row_valid),
      .row_live(row_live),
      .row_bank(row_bank),
      .row_slot(row_slot),
      .row_total(row_total),
      .row_sat(row_sat),
      .jet_valid(jet_valid),
      .jet_kept(jet_kept),
      .jet_word(jet_word),
      .jet_bin(jet_bin),
      .jet_ring(jet_ring),
      .jet_bank(jet_bank),
      .event_end(event_end),
      .ht_valid(ht_valid),
      .ht_word(ht_word),
      .et_word(et_word)
  );

  // Saturation flag of the column sums
  // Its reset value lasts only until the slot 0 row, so it is compared while the row slot is past 0.
  assign column_sat = (row_slot == '0) ? 1'b0 : u_sums.column_sat_q;

endmodule
