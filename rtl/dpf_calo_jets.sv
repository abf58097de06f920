// Jet finder, jet sorter and energy sums of the calorimeter trigger
module dpf_calo_jets
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA  = 32,
    parameter int unsigned N_CORE = 8,
    parameter int unsigned N_JETS = 12
) (
    input logic clk,
    input logic rst,

    dpf_calo_window_if.sink window,
    dpf_calo_cfg_if.sink cfg,
    dpf_calo_jets_if.source jets
);

  // Finder results
  logic row_valid;
  logic row_live;
  logic row_bank;
  logic [ROW_SLOT_W-1:0] row_slot;
  logic [N_CORE-1:0][TOTAL_W-1:0] row_total;
  logic [N_CORE-1:0] row_sat;
  logic jet_valid;
  logic jet_kept;
  logic [63:0] jet_word;
  logic [ETA_BIN_W-1:0] jet_bin;
  logic [RING_W-1:0] jet_ring;
  logic jet_bank;
  logic event_end;

  dpf_calo_jet_finder #(
      .N_ETA (N_ETA),
      .N_CORE(N_CORE)
  ) u_finder (
      .clk(clk),
      .rst(rst),
      .window(window),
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
      .event_end(event_end)
  );

  // Sums
  logic ht_valid;
  logic [63:0] ht_word;
  logic [63:0] et_word;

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

  // Sorter and payload
  dpf_calo_jet_sorter #(
      .N_JETS(N_JETS)
  ) u_sorter (
      .clk(clk),
      .rst(rst),
      .jet_valid(jet_valid),
      .jet_kept(jet_kept),
      .jet_word(jet_word),
      .event_end(event_end),
      .ht_valid(ht_valid),
      .ht_word(ht_word),
      .et_word(et_word),
      .jets(jets)
  );

endmodule
