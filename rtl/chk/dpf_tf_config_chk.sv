// Event schedule and in-flight checks of dpf_tf_config
module dpf_tf_config_chk
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst_core,

    input logic slot_start,
    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,

    input logic status_valid,
    input logic [EPOCH_W-1:0] status_epoch,
    input logic event_bank
);

  localparam int unsigned MAX_IN_FLIGHT = HEADER_CYCLE / SLOT_CYCLES + 1;
  localparam int unsigned STAMPS = 8;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned PTR_W = $clog2(STAMPS);
  localparam int unsigned DUE_W = $clog2(STAMPS + 1);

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

  // Every slot gives one event status at S + 199, with the bank and epoch of its slot start
  a_status_on_time :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |->
                   in_flight_q != '0 && age == STAMP_W'(HEADER_CYCLE));

  a_status_not_late :
  assert property (@(posedge clk) disable iff (rst_core) in_flight_q != '0 |-> age <= STAMP_W'(HEADER_CYCLE));

  a_event_bank :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |-> event_bank == oldest.bank);

  a_event_epoch :
  assert property (@(posedge clk) disable iff (rst_core) status_valid |-> status_epoch == oldest.epoch);

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (rst_core) in_flight_q <= DUE_W'(MAX_IN_FLIGHT));

endmodule

bind dpf_tf_config dpf_tf_config_chk u_config_chk (
    .clk(clk),
    .rst_core(rst_core),
    .slot_start(tim.slot_start),
    .active_bank(active_bank),
    .epoch(epoch),
    .status_valid(status_valid),
    .status_epoch(status.epoch),
    .event_bank(event_bank)
);
