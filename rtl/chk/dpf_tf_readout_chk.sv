// Readout lane checks
module dpf_tf_readout_chk
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_COLUMNS = 8,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned FIRST_COLUMN = 7,
    parameter bit DESCENDING = 1'b1
) (
    input logic clk,
    input logic rst,

    input logic init,
    input logic [N_PHI-1:0] rows[N_COLUMNS],
    input logic [N_COLUMNS-1:0] nonempty,
    input logic [N_COLUMNS-1:0] select,
    input logic start,
    input logic valid,
    input logic [4:0] column,
    input logic [5:0] row,
    input logic count_valid,
    input logic [CAND_W-1:0] count
);

  localparam int unsigned SENT_W = $clog2(LANE_TRACKS + 1);
  localparam int unsigned WALK_W = 6;

  // Candidates sent since start, and cycles since start up to the end of the window
  logic [SENT_W-1:0] sent_q;
  logic [SENT_W-1:0] since_start_q;
  logic window_q;
  logic count_seen_q;
  logic [CAND_W-1:0] count_q;
  logic [SENT_W-1:0] sent_now;
  logic [CAND_W-1:0] expected_sent;
  logic [WALK_W-1:0] walk;

  assign sent_now = start ? '0 : sent_q;
  assign expected_sent = (count_q > CAND_W'(LANE_TRACKS)) ? CAND_W'(LANE_TRACKS) : count_q;
  assign walk = DESCENDING ? WALK_W'(FIRST_COLUMN) - WALK_W'(column) : WALK_W'(column) - WALK_W'(FIRST_COLUMN);

  always_ff @(posedge clk) begin
    if (rst) begin
      sent_q <= '0;
      since_start_q <= '0;
      window_q <= 1'b0;
      count_seen_q <= 1'b0;
    end else begin
      if (start) begin
        window_q <= 1'b1;
        since_start_q <= SENT_W'(1);
      end else if (window_q) begin
        since_start_q <= since_start_q + 1'b1;
        if (since_start_q == SENT_W'(LANE_TRACKS)) begin
          window_q <= 1'b0;
        end
      end
      sent_q <= sent_now + SENT_W'(valid);
      if (init) begin
        count_seen_q <= 1'b0;
      end else if (count_valid) begin
        count_seen_q <= 1'b1;
      end
    end
    if (count_valid) begin
      count_q <= count;
    end
  end

  a_start_after_init :
  assert property (@(posedge clk) disable iff (rst) init |-> ##2 start);

  a_start_has_init :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && !$past(rst, 2) && start |-> $past(init, 2));

  a_limit :
  assert property (@(posedge clk) disable iff (rst) valid |-> sent_now < SENT_W'(LANE_TRACKS));

  a_contiguous :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && valid && !start |-> $past(valid) && window_q);

  a_order :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && valid && !start |-> {walk, row} > $past(
      {walk, row}
  ));

  a_inside :
  assert property (@(posedge clk) disable iff (rst) valid |-> walk < WALK_W'(N_COLUMNS) && {1'b0, row} < 7'(N_PHI));

  a_select :
  assert property (@(posedge clk) disable iff (rst) $onehot0(select));

  // Every candidate is sent or counted as truncated
  a_balance :
  assert property (@(posedge clk) disable iff (rst) window_q && since_start_q == SENT_W'(LANE_TRACKS) && count_seen_q
                   |-> CAND_W'(sent_q) == expected_sent);

  a_count_in_time :
  assert property (@(posedge clk) disable iff (rst) window_q && since_start_q == SENT_W'(LANE_TRACKS) |-> count_seen_q);

  // Walk reference
  // Walk index k and row w make bit N_PHI k + w of the lane's candidate bits as they stood at init, so the
  // specified order is ascending bit order, and each candidate must be the lowest bit above the one before it.
  localparam int unsigned BITS = N_COLUMNS * N_PHI;
  localparam int unsigned HOLD = LANE_TRACKS + 1;

  logic [BITS-1:0] rows_now;
  logic [BITS-1:0] held_q;
  logic [SENT_W-1:0] hold_q;
  logic [31:0] last_q;
  logic [31:0] key;
  logic [BITS-1:0] next_bit;
  logic [31:0] next_key;

  always_comb begin
    for (int unsigned k = 0; k < N_COLUMNS; k++) begin
      rows_now[N_PHI*k+:N_PHI] = rows[k];
    end
    key = 32'(walk) * N_PHI + 32'(row);
    next_bit = '0;
    next_key = '0;
    for (int b = BITS - 1; b >= 0; b--) begin
      if (held_q[b] && (sent_now == '0 || b > last_q)) begin
        next_bit = '0;
        next_bit[b] = 1'b1;
        next_key = b;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_q <= '0;
    end else if (init) begin
      hold_q <= SENT_W'(HOLD);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
    if (init) held_q <= rows_now;
    if (valid) last_q <= key;
  end

  // The readout reads the rows at init and at each column change, so they must hold while it walks
  a_rows_held :
  assert property (@(posedge clk) disable iff (rst) hold_q != '0 |-> rows_now == held_q);

  logic [N_COLUMNS-1:0] rows_any;

  always_comb begin
    for (int unsigned k = 0; k < N_COLUMNS; k++) begin
      rows_any[k] = |rows[k];
    end
  end

  a_nonempty :
  assert property (@(posedge clk) disable iff (rst) init || hold_q != '0 |-> nonempty == rows_any);

  a_walk_next :
  assert property (@(posedge clk) disable iff (rst) valid |-> next_bit != '0 && key == next_key);

  a_walk_complete :
  assert property (@(posedge clk) disable iff (rst) (start || window_q) && !valid && sent_now < SENT_W'(LANE_TRACKS)
                   |-> next_bit == '0);

  a_count_value :
  assert property (@(posedge clk) disable iff (rst) count_valid |-> 32'(count) == $countones(held_q));

endmodule

bind dpf_tf_readout dpf_tf_readout_chk #(
    .N_COLUMNS(N_COLUMNS),
    .N_PHI(N_PHI),
    .FIRST_COLUMN(FIRST_COLUMN),
    .DESCENDING(DESCENDING)
) u_dpf_tf_readout_chk (
    .clk(clk),
    .rst(rst),
    .init(init),
    .rows(rows),
    .nonempty(nonempty),
    .select(select),
    .start(cand.start),
    .valid(cand.valid),
    .column(cand.column),
    .row(cand.row),
    .count_valid(count_valid),
    .count(count)
);
