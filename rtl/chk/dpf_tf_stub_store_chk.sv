// Stub store checks: an event's buffer is written only in its own fill and kept until its fetches are done
module dpf_tf_stub_store_chk
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned SLOTS = 3,
    parameter int unsigned AGE_W = 8,
    parameter int unsigned AGE_READ_SETUP = 69
) (
    input logic clk,
    input logic rst,

    input logic [SLOTS-1:0] slot_active,
    input logic [AGE_W-1:0] slot_age[SLOTS],
    input logic [N_LAYERS-1:0] write_valid,
    input logic [STORE_BUFFER_W-1:0] write_buffer,
    input logic read_init,
    input logic [STORE_BUFFER_W-1:0] read_store_buffer
);

  // A fit lane fetches in the cycle of each candidate, so the fetches run from init + 2 to init + 1 + LANE_TRACKS.
  // The store registers the read, so a write in the last fetch cycle would still be safe, but we flag it too.
  localparam int unsigned FETCH_SPAN = 1 + LANE_TRACKS;
  localparam int unsigned SPAN_W = $clog2(FETCH_SPAN + 1);

  logic [SPAN_W-1:0] fetching_q[SLOTS];
  logic [ SLOTS-1:0] fetching;
  logic [ SLOTS-1:0] filling;

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < SLOTS; b++) begin
      if (rst) begin
        fetching_q[b] <= '0;
      end else if (read_init && read_store_buffer == STORE_BUFFER_W'(b)) begin
        fetching_q[b] <= SPAN_W'(FETCH_SPAN);
      end else if (fetching_q[b] != '0) begin
        fetching_q[b] <= fetching_q[b] - 1'b1;
      end
    end
  end

  // Stub i of an event is written at slot age i + 1
  always_comb begin
    for (int unsigned b = 0; b < SLOTS; b++) begin
      fetching[b] = fetching_q[b] != '0;
      filling[b]  = slot_active[b] && slot_age[b] >= AGE_W'(1) && slot_age[b] <= AGE_W'(MAX_LINK_OBJ);
    end
  end

  a_write_in_fill :
  assert property (@(posedge clk) disable iff (rst) |write_valid |-> write_buffer < STORE_BUFFER_W'(SLOTS) && filling[write_buffer]);

  a_write_not_fetched :
  assert property (@(posedge clk) disable iff (rst) |write_valid |-> !fetching[write_buffer]);

  a_read_of_filled :
  assert property (@(posedge clk) disable iff (rst) read_init |-> slot_active[read_store_buffer] &&
      slot_age[read_store_buffer] == AGE_W'(AGE_READ_SETUP + 1));

endmodule

bind dpf_tf_front dpf_tf_stub_store_chk #(
    .SLOTS(SLOTS),
    .AGE_W(AGE_W),
    .AGE_READ_SETUP(AGE_READ_SETUP)
) u_dpf_tf_stub_store_chk (
    .clk(clk),
    .rst(rst),
    .slot_active(slot_active_q),
    .slot_age(slot_age_q),
    .write_valid(kept_q),
    .write_buffer(fill_slot_q),
    .read_init(read_init_q),
    .read_store_buffer(read_store_buffer_q)
);
