// Hough array checks: event spacing and the lifetime of each column buffer
module dpf_tf_hough_chk
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned SLOTS = 3,
    parameter int unsigned AGE_W = 8,
    parameter int unsigned AGE_READ_SETUP = 69
) (
    input logic clk,
    input logic rst,

    input logic first,
    input logic [SLOTS-1:0] slot_active,
    input logic [AGE_W-1:0] slot_age[SLOTS],
    input logic [SLOTS-1:0] slot_parity,

    input logic [N_LAYERS-1:0][N_QPT-1:0] stub_low,
    input logic [N_LAYERS-1:0][N_QPT-1:0] stub_high,
    input logic fill_clear,
    input logic fill_buffer,
    input logic [N_QPT-1:0] read_buffers,
    input logic [N_PHI-1:0] read_rows[N_QPT],
    input logic [N_LANES-1:0] cand_valid
);

  // A buffer is locked from the cycle its candidate bits are final until its last cell read
  localparam int unsigned AGE_THRESHOLD = AGE_READ_SETUP + 1;
  localparam int unsigned AGE_READ_END = AGE_READ_SETUP + 2 + LANE_TRACKS;

  // Column inputs are registered in the column, so a write or clear lands one cycle after it is asked for
  logic write_q;
  logic clear_q;
  logic buffer_q;
  logic [1:0] written;
  logic [1:0] locked;
  logic [1:0] threshold;
  logic [1:0] fresh_q;
  logic read_buffer_q;
  logic read_written_q;
  logic rst_q;
  logic read_buffer;
  logic too_close;

  assign read_buffer = read_buffers[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      write_q <= 1'b0;
      clear_q <= 1'b0;
      fresh_q <= '0;
    end else begin
      write_q <= |stub_low || |stub_high;
      clear_q <= fill_clear;
      for (int unsigned b = 0; b < 2; b++) begin
        if (clear_q && buffer_q == 1'(b)) begin
          fresh_q[b] <= 1'b1;
        end else if (threshold[b]) begin
          fresh_q[b] <= 1'b0;
        end
      end
    end
    buffer_q <= fill_buffer;
    read_buffer_q <= read_buffer;
    read_written_q <= written[read_buffer];
    rst_q <= rst;
  end

  always_comb begin
    locked = '0;
    threshold = '0;
    too_close = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (slot_active[s] && slot_age[s] >= AGE_W'(AGE_THRESHOLD) && slot_age[s] <= AGE_W'(AGE_READ_END)) begin
        locked[slot_parity[s]] = 1'b1;
      end
      if (slot_active[s] && slot_age[s] == AGE_W'(AGE_THRESHOLD)) begin
        threshold[slot_parity[s]] = 1'b1;
      end
      if (slot_active[s] && slot_age[s] < AGE_W'(SLOT_CYCLES)) begin
        too_close = 1'b1;
      end
    end
    for (int unsigned b = 0; b < 2; b++) begin
      written[b] = (write_q || clear_q) && buffer_q == 1'(b);
    end
  end

  a_event_spacing :
  assert property (@(posedge clk) disable iff (rst) first |-> !too_close);

  a_lifetime :
  assert property (@(posedge clk) disable iff (rst) (written & locked) == '0);

  a_fill_after_clear :
  assert property (@(posedge clk) disable iff (rst) write_q |-> fresh_q[buffer_q]);

  a_read_copies :
  assert property (@(posedge clk) disable iff (rst) read_buffers == '0 || read_buffers == '1);

  // The readout reads the locked buffer, and its candidate bits hold from the threshold cycle to the last read
  logic [N_QPT*N_PHI-1:0] rows_flat;

  always_comb begin
    for (int unsigned c = 0; c < N_QPT; c++) begin
      rows_flat[N_PHI*c+:N_PHI] = read_rows[c];
    end
  end

  a_read_locked :
  assert property (@(posedge clk) disable iff (rst) locked[0] || locked[1] |-> locked[read_buffer]);

  a_rows_stable :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && locked[read_buffer] && !threshold[read_buffer] |-> rows_flat == $past(
      rows_flat
  ));

  // A candidate on cand was read from the read buffer in the cycle before
  a_read_write :
  assert property (@(posedge clk) disable iff (rst) !rst_q && |cand_valid |->
                   !read_written_q && read_buffer_q == read_buffer);

endmodule

bind dpf_tf_front dpf_tf_hough_chk #(
    .N_QPT(N_QPT),
    .N_PHI(N_PHI),
    .SLOTS(SLOTS),
    .AGE_W(AGE_W),
    .AGE_READ_SETUP(AGE_READ_SETUP)
) u_dpf_tf_hough_chk (
    .clk(clk),
    .rst(rst),
    .first(lanes.first),
    .slot_active(slot_active_q),
    .slot_age(slot_age_q),
    .slot_parity(slot_parity_q),
    .stub_low(stub_low),
    .stub_high(stub_high),
    .fill_clear(fill_clear_q),
    .fill_buffer(fill_buffer_q),
    .read_buffers(column_read_buffer),
    .read_rows(column_rows),
    .cand_valid({cand1.valid, cand0.valid})
);
