// EM and hadronic cluster finders on the row window, each followed by its queue.
// The EM finder passes the sent seeds of every row to the hadronic finder, which removes their 3 x 3 ECAL from its
// residual. An event's EM done leaves at S + 96 and its hadronic done at S + 107.
module dpf_calo_clusters
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA  = 32,
    parameter int unsigned N_CORE = 8
) (
    input logic clk,
    input logic rst,

    dpf_calo_window_if.sink window,
    dpf_calo_cfg_if.sink cfg,

    dpf_calo_cluster_if.source em,
    dpf_calo_cluster_if.source had
);

  localparam int unsigned POSITIONS = N_CORE / 2;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 1);

  // The push parities and queue fills are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic em_push_parity;
  logic had_push_parity;
  logic [FILL_W-1:0] em_fill;
  logic [FILL_W-1:0] had_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // EM clusters
  logic [POSITIONS-1:0] em_push_valid;
  logic [POSITIONS-1:0][63:0] em_push_word;
  logic em_push_done;
  logic [CLUSTER_COUNT_W-1:0] em_push_failed;
  logic sent_valid;
  logic [N_CORE+2*COVER_HALO-1:0] sent;
  logic [ROW_SLOT_W-1:0] sent_slot;
  logic sent_parity;

  dpf_calo_em_finder #(
      .N_ETA (N_ETA),
      .N_CORE(N_CORE)
  ) u_em (
      .clk(clk),
      .rst(rst),
      .window(window),
      .cfg(cfg),
      .push_valid(em_push_valid),
      .push_word(em_push_word),
      .push_done(em_push_done),
      .push_failed(em_push_failed),
      .push_parity(em_push_parity),
      .sent_valid(sent_valid),
      .sent(sent),
      .sent_slot(sent_slot),
      .sent_parity(sent_parity)
  );

  dpf_calo_cluster_queue #(
      .LANES(POSITIONS),
      .DEPTH(QUEUE_DEPTH)
  ) u_em_queue (
      .clk(clk),
      .rst(rst),
      .push_valid(em_push_valid),
      .push_word(em_push_word),
      .push_done(em_push_done),
      .push_failed(em_push_failed),
      .out(em),
      .occupancy(em_fill)
  );

  // Hadronic clusters
  logic [POSITIONS-1:0] had_push_valid;
  logic [POSITIONS-1:0][63:0] had_push_word;
  logic had_push_done;

  dpf_calo_had_finder #(
      .N_ETA (N_ETA),
      .N_CORE(N_CORE)
  ) u_had (
      .clk(clk),
      .rst(rst),
      .window(window),
      .cfg(cfg),
      .sent_valid(sent_valid),
      .sent(sent),
      .sent_slot(sent_slot),
      .sent_parity(sent_parity),
      .push_valid(had_push_valid),
      .push_word(had_push_word),
      .push_done(had_push_done),
      .push_parity(had_push_parity)
  );

  dpf_calo_cluster_queue #(
      .LANES(POSITIONS),
      .DEPTH(QUEUE_DEPTH)
  ) u_had_queue (
      .clk(clk),
      .rst(rst),
      .push_valid(had_push_valid),
      .push_word(had_push_word),
      .push_done(had_push_done),
      .push_failed('0),
      .out(had),
      .occupancy(had_fill)
  );

endmodule
