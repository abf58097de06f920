// Event schedule, in-flight, result and balance checks of dpf_calo_top
module dpf_calo_config_chk
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_JETS = 12,
    parameter int unsigned OUT_DELAY = OUT_DELAY_DEFAULT
) (
    input logic clk,
    input logic rst_core,

    dpf_timing_if.sink tim,
    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,

    dpf_calo_row_if.sink rows,
    dpf_calo_cluster_if.sink em,
    dpf_calo_cluster_if.sink had,
    dpf_calo_jets_if.sink jets,

    input logic status_valid,
    /* verilator lint_off UNUSED */  // only the tag and the counts of the frames are checked here
    input dpf_calo_status_t status,
    /* verilator lint_on UNUSED */
    input logic event_bank,

    input logic [CALO_OUTS-1:0] out_valid,
    input logic [CALO_OUTS-1:0] out_eoe,
    input logic [CALO_OUTS-1:0][63:0] out_data
);

  localparam int unsigned MAX_IN_FLIGHT = OUT_DELAY / SLOT_CYCLES + 1;
  localparam int unsigned STAMPS = 8;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned PTR_W = $clog2(STAMPS);
  localparam int unsigned DUE_W = $clog2(STAMPS + 1);
  localparam int unsigned SOURCES = 4;

  typedef struct packed {
    logic [STAMP_W-1:0] cycle;
    logic bank;
    logic [EPOCH_W-1:0] epoch;
  } start_t;

  // Slot starts whose status is still due
  logic [STAMP_W-1:0] now_q;
  start_t [STAMPS-1:0] start_q;
  logic [PTR_W-1:0] push_ptr_q;
  logic [PTR_W-1:0] pop_ptr_q;
  logic [DUE_W-1:0] in_flight_q;
  start_t oldest;
  logic [STAMP_W-1:0] age;
  logic slot_start;

  assign slot_start = tim.slot_start;
  assign oldest = start_q[pop_ptr_q];
  assign age = now_q - oldest.cycle;

  always_ff @(posedge clk) begin
    if (rst_core) begin
      now_q <= '0;
      push_ptr_q <= '0;
      pop_ptr_q <= '0;
      in_flight_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (slot_start) begin
        start_q[push_ptr_q] <= '{cycle: now_q, bank: active_bank, epoch: epoch};
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (status_valid) pop_ptr_q <= pop_ptr_q + 1'b1;
      in_flight_q <= in_flight_q + DUE_W'(slot_start) - DUE_W'(status_valid);
    end
  end

  // Every slot gives one event status at S + OUT_DELAY, with the bank and epoch of its slot start
  a_status_on_time :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |->
                   in_flight_q != '0 && age == STAMP_W'(OUT_DELAY));

  a_status_not_late :
  assert property (@(posedge clk) disable iff (rst_core) in_flight_q != '0 |-> age <= STAMP_W'(OUT_DELAY));

  a_event_bank :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |-> event_bank == oldest.bank);

  a_event_epoch :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |-> status.epoch == oldest.epoch);

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (rst_core) in_flight_q <= DUE_W'(MAX_IN_FLIGHT));

  // Results of every source, one per event in event order, by S + RESULTS_CYCLE
  logic [SOURCES-1:0] result;
  logic [SOURCES-1:0][PTR_W-1:0] result_ptr_q;
  logic [SOURCES-1:0][DUE_W-1:0] owed_q;
  logic [SOURCES-1:0][DUE_W-1:0] held_q;

  assign result = {jets.done, had.done, em.done, rows.counts_valid};

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    logic [STAMP_W-1:0] result_age;

    assign result_age = now_q - start_q[result_ptr_q[s]].cycle;

    always_ff @(posedge clk) begin
      if (rst_core) begin
        result_ptr_q[s] <= '0;
        owed_q[s] <= '0;
        held_q[s] <= '0;
      end else begin
        if (result[s]) result_ptr_q[s] <= result_ptr_q[s] + 1'b1;
        owed_q[s] <= owed_q[s] + DUE_W'(slot_start) - DUE_W'(result[s]);
        held_q[s] <= held_q[s] + DUE_W'(result[s]) - DUE_W'(status_valid);
      end
    end

    a_result_of_started_event :
    assert property (@(posedge clk) disable iff (rst_core) result[s] |-> owed_q[s] != '0);

    a_result_on_time :
    assert property (@(posedge clk) disable iff (rst_core) owed_q[s] != '0 |-> result_age <= STAMP_W'(RESULTS_CYCLE));

    a_result_at_frame :
    assert property (@(posedge clk) disable iff (rst_core) !$past(rst_core) && status_valid |-> $past(held_q[s]) != '0);

    a_result_room :
    assert property (@(posedge clk) disable iff (rst_core) held_q[s] <= DUE_W'(MAX_IN_FLIGHT));
  end

  // Headers of the three links
  logic [CALO_OUTS-1:0] in_frame_q;
  logic [CALO_OUTS-1:0] header;
  logic [CALO_OUTS-1:0][31:0] expected_count;
  logic [2:0] flags_any;

  assign header = out_valid & ~in_frame_q;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < CALO_OUTS; k++) begin
      if (rst_core) begin
        in_frame_q[k] <= 1'b0;
      end else if (out_valid[k]) begin
        in_frame_q[k] <= !out_eoe[k];
      end
    end
  end

  always_comb begin
    expected_count[OUT_HAD] = 32'(status.had_sent);
    expected_count[OUT_EM] = 32'(status.em_sent);
    expected_count[OUT_JET] = 32'(status.jets_sent) + 2;
    flags_any = '0;
    for (int unsigned l = 0; l < CALO_LINKS; l++) begin
      flags_any = flags_any | status.link_flags[3*l+:3];
    end
  end

  for (genvar k = 0; k < CALO_OUTS; k++) begin : g_link
    logic [63:0] data;

    assign data = out_data[k];

    a_header_at_status :
    assert property (@(posedge clk) disable iff (rst_core) header[k] == status_valid);

    a_header_count :
    assert property (@(posedge clk) disable iff (rst_core) header[k] |->
                     32'(data[HDR_COUNT_LSB+:HDR_COUNT_W]) == expected_count[k]);

    a_header_tag :
    assert property (@(posedge clk) disable iff (rst_core) header[k] |->
                     data[HDR_ID_LSB+:EVENT_ID_W] == status.event_id && data[HDR_BX_LSB+:BX_W] == status.bx &&
                     data[OH_EPOCH_LSB+:EPOCH_W] == status.epoch && data[OH_NOT_LEARNED] == !status.id_learned);

    a_header_flags :
    assert property (@(posedge clk) disable iff (rst_core) header[k] |->
                     data[OH_SHORT] == flags_any[FLAG_SHORT] && data[OH_LONG] == flags_any[FLAG_LONG] &&
                     data[OH_MISALIGNED] == flags_any[FLAG_MISALIGNED] && data[OH_TIMING] == status.timing_err);
  end

  // Jet balance
  logic [31:0] kept;

  assign kept = 32'(status.jets_sent) + 32'(status.jets_truncated);

  a_jet_balance :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |->
                   32'(status.jets_found) == 32'(status.jets_below) + kept);

  a_jets_sent :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |->
                   32'(status.jets_sent) == (kept > N_JETS ? N_JETS : kept));

endmodule

bind dpf_calo_top dpf_calo_config_chk #(
    .N_JETS(N_JETS),
    .OUT_DELAY(OUT_DELAY)
) u_config_chk (
    .clk(clk),
    .rst_core(rst_core),
    .tim(tim_bus),
    .active_bank(active_bank),
    .epoch(epoch),
    .rows(row_bus),
    .em(em_bus),
    .had(had_bus),
    .jets(jets_bus),
    .status_valid(status_valid),
    .status(status),
    .event_bank(event_bank),
    .out_valid(out_valid),
    .out_eoe(out_eoe),
    .out_data(out_data)
);
