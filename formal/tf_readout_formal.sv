// Formal wrapper of dpf_tf_readout
module tf_readout_formal
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_COLUMNS = 4,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned FIRST_COLUMN = 3,
    parameter bit DESCENDING = 1'b1
) (
    input logic clk,
    input logic rst,
    input logic init,
    input logic [STORE_BUFFER_W-1:0] init_store_buffer,
    input logic init_bank,
    input logic [N_COLUMNS*N_PHI-1:0] rows_in
);

  localparam int unsigned BITS = N_COLUMNS * N_PHI;
  localparam int unsigned INDEX_W = $clog2(BITS);
  localparam int unsigned TOTAL_W = $clog2(BITS + 1);
  localparam int unsigned ROW_W = $clog2(N_PHI);
  localparam int unsigned WALK_W = $clog2(N_COLUMNS);
  localparam int unsigned AGE_W = 8;

  logic started;
  logic [N_PHI-1:0] rows[N_COLUMNS];
  logic [N_COLUMNS-1:0] nonempty;
  dpf_tf_cell_t [N_LAYERS-1:0] cells[N_COLUMNS][N_PHI];
  logic [N_COLUMNS-1:0] select;
  logic count_valid;
  logic [STORE_BUFFER_W-1:0] count_buffer;
  logic [CAND_W-1:0] count;

  dpf_tf_cand_if cand ();

  dpf_tf_readout #(
      .N_COLUMNS(N_COLUMNS),
      .N_PHI(N_PHI),
      .FIRST_COLUMN(FIRST_COLUMN),
      .DESCENDING(DESCENDING)
  ) dut (
      .clk(clk),
      .rst(rst),
      .init(init),
      .init_store_buffer(init_store_buffer),
      .init_bank(init_bank),
      .rows(rows),
      .nonempty(nonempty),
      .cells(cells),
      .select(select),
      .cand(cand),
      .count_valid(count_valid),
      .count_buffer(count_buffer),
      .count(count)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Environment
  // The candidate bits of the read buffer are final at init and hold until the next init, because the Hough
  // buffer is locked from its threshold cycle to the end of its readout (tf_hough_lifetime), and the readout
  // looks at them only at init and while it emits. Events are at least a slot apart.
  logic [BITS-1:0] held_q;
  logic [BITS-1:0] all_rows;
  logic [AGE_W-1:0] age_q;
  logic seen_q;

  assign all_rows = init ? rows_in : held_q;

  always_ff @(posedge clk) begin
    if (init) held_q <= rows_in;
  end

  always_comb begin
    for (int unsigned k = 0; k < N_COLUMNS; k++) begin
      rows[k] = all_rows[N_PHI*k+:N_PHI];
      nonempty[k] = |rows[k];
      for (int unsigned w = 0; w < N_PHI; w++) cells[k][w] = '0;
    end
  end

  always_comb begin
    if (!started) assume (rst);
    if (init && seen_q) assume (age_q >= AGE_W'(dpf_base_pkg::SLOT_CYCLES));
  end

  // Reference walk
  // Walk index k and row w make the bit N_PHI k + w, so the specified order is ascending bit order. Each
  // candidate must be the lowest candidate bit above the one sent before it, and an event sends the first
  // min(total, 64) of them from the cycle of start without a gap. The count itself is tf_hough_count.
  logic [TOTAL_W-1:0] sent_q;
  logic [INDEX_W-1:0] last_q;
  logic [BITS-1:0] above;
  logic [BITS-1:0] next_bit;
  logic [INDEX_W-1:0] next_index;
  logic [STORE_BUFFER_W-1:0] buffer_q;
  logic bank_q;
  logic [N_COLUMNS-1:0] select_q;

  always_comb begin
    above = '0;
    for (int unsigned b = 0; b < BITS; b++) begin
      above[b] = (sent_q == '0) || INDEX_W'(b) > last_q;
    end
    next_bit   = held_q & above & ~((held_q & above) - 1'b1);
    next_index = '0;
    for (int unsigned b = 0; b < BITS; b++) begin
      if (next_bit[b]) next_index = INDEX_W'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_q <= 1'b0;
      age_q  <= '0;
      sent_q <= '0;
    end else begin
      if (init) begin
        seen_q <= 1'b1;
        age_q <= AGE_W'(1);
        sent_q <= '0;
        buffer_q <= init_store_buffer;
        bank_q <= init_bank;
      end else begin
        if (age_q != '1) age_q <= age_q + 1'b1;
        if (cand.valid) begin
          sent_q <= sent_q + 1'b1;
          last_q <= next_index;
        end
      end
    end
    select_q <= select;
  end

  // Candidate column and row of a bit
  function automatic logic [CAND_COLUMN_W-1:0] bit_column(input logic [INDEX_W-1:0] index);
    int unsigned walk;
    walk = 32'(index) / N_PHI;
    return CAND_COLUMN_W'(DESCENDING ? FIRST_COLUMN - walk : FIRST_COLUMN + walk);
  endfunction

  // Walk state
  // These are invariants of the walk, stated so that induction closes at a short depth. The bits still to be sent
  // are those of the current column's rows, the waiting column and the remaining columns, in that walk order.
  logic [BITS-1:0] sent_through;
  logic [BITS-1:0] to_send;
  logic [BITS-1:0] pending;

  always_comb begin
    for (int unsigned b = 0; b < BITS; b++) begin
      if (cand.valid) sent_through[b] = INDEX_W'(b) <= next_index;
      else sent_through[b] = sent_q != '0 && INDEX_W'(b) <= last_q;
    end
    to_send = held_q & ~sent_through;
    for (int unsigned k = 0; k < N_COLUMNS; k++) begin
      pending[N_PHI*k+:N_PHI] = (dut.current_valid_q && 32'(dut.current_walk_q) == k ? dut.current_rows_q : '0) |
          (dut.waiting_valid_q && 32'(dut.waiting_walk_q) == k ? dut.waiting_rows_q : '0) |
          (dut.remaining_q[k] ? held_q[N_PHI*k+:N_PHI] : '0);
    end
  end

  always_comb begin
    if (started && !rst && !init) begin
      if (!seen_q) assert (!dut.active_q && !dut.finding_first_q);
      if (seen_q) begin
        assert (dut.finding_first_q == (age_q == AGE_W'(1)));
        if (age_q < AGE_W'(2)) begin
          assert (sent_q == '0);
        end else begin
          assert (32'(sent_q) <= 32'(age_q) - 2 && 32'(sent_q) <= LANE_TRACKS);
        end
        if (sent_q != '0) assert (held_q[last_q]);
        // Once the candidates stop, the walk has run out or sent 64
        if (age_q >= AGE_W'(1) && 32'(sent_q) + 32'(cand.valid) < 32'(age_q) - 1) begin
          assert (!(dut.active_q && dut.current_valid_q));
        end
        assert (32'(dut.emitted_q) == 32'(sent_q) + 32'(cand.valid));
        assert (dut.active_q == (32'(dut.emitted_q) != LANE_TRACKS));
        assert (dut.store_buffer_q == buffer_q && dut.bank_q == bank_q);
        if (dut.active_q) assert (pending == to_send);
      end
      if (dut.current_valid_q) begin
        assert (dut.current_rows_q != '0);
        assert (32'(dut.current_walk_q) < N_COLUMNS);
        assert (dut.current_select_q == N_COLUMNS'(1) << dut.current_walk_q);
      end else begin
        assert (dut.current_select_q == '0 && !dut.waiting_valid_q);
      end
      if (dut.waiting_valid_q) begin
        assert (dut.waiting_rows_q != '0);
        assert (dut.waiting_walk_q > dut.current_walk_q && 32'(dut.waiting_walk_q) < N_COLUMNS);
        assert (dut.waiting_select_q == N_COLUMNS'(1) << dut.waiting_walk_q);
      end else begin
        assert (dut.waiting_select_q == '0 && dut.remaining_q == '0);
      end
      for (int unsigned k = 0; k < N_COLUMNS; k++) begin
        if (dut.remaining_q[k]) begin
          assert (dut.waiting_valid_q && WALK_W'(k) > dut.waiting_walk_q && held_q[N_PHI*k+:N_PHI] != '0);
        end
        if (dut.waiting_valid_q && 32'(dut.waiting_walk_q) == k) assert (dut.waiting_rows_q == held_q[N_PHI*k+:N_PHI]);
      end
    end
  end

  // Properties
  always_comb begin
    if (started && !rst && seen_q && !init) begin
      // The lowest candidates in walk order from start without a gap, until 64 have left or none is left
      assert (cand.start == (age_q == AGE_W'(2)));
      assert (cand.valid == (age_q >= AGE_W'(2) && 32'(sent_q) == 32'(age_q) - 2 && 32'(sent_q) < LANE_TRACKS &&
                             next_bit != '0));

      // Walk order, each candidate bit once
      if (cand.valid) begin
        assert (next_bit != '0);
        assert (cand.column == bit_column(next_index));
        assert (cand.row == CAND_ROW_W'(next_index[ROW_W-1:0]));
        assert (select_q == N_COLUMNS'(1) << (32'(next_index) / N_PHI));
        assert (cand.store_buffer == buffer_q && cand.bank == bank_q);
      end

    end
    if (started && !rst && init) assert (!cand.valid && !cand.start);

    // The candidate count takes every candidate bit at init, and tf_hough_count proves the count itself
    if (started && !rst) begin
      assert (dut.u_count.in_valid == init && dut.u_count.in_tag == init_store_buffer);
      assert (dut.u_count.in_bits == all_rows);
      assert (count_valid == dut.u_count.out_valid && count == dut.u_count.out_count);
    end
    if (started && !rst) assert ((select & (select - 1'b1)) == '0);
    if (started && !rst && !seen_q) assert (!cand.valid && !cand.start);
  end

endmodule
