// Track finder front: stub store, Hough array and the two readout lanes, on a fixed schedule from lanes.first.
// Each event in flight holds one of three slots, picked in turn, so the slot index is also its stub store buffer,
// and each slot counts the cycles since the event's lanes.first. The event's Hough buffer is its parity. Every
// scheduled step fires on a slot age, and the counts of an event collect in its slot until they leave on front.
module dpf_tf_front
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT   = 16,
    parameter int unsigned N_PHI   = 32,
    parameter int unsigned N_STUBS = 64
) (
    input logic clk,
    input logic rst,

    dpf_lane_if.sink   lanes,
    dpf_tf_cfg_if.sink cfg,

    dpf_tf_cand_if.source cand0,
    dpf_tf_cand_if.source cand1,
    dpf_tf_fetch_if.store fetch0,
    dpf_tf_fetch_if.store fetch1,

    dpf_tf_front_if.source front
);

  localparam int unsigned HALF = N_QPT / 2;
  localparam int unsigned ROW_W = $clog2(N_PHI);
  localparam int unsigned SLOTS = STORE_BUFFERS;
  localparam int unsigned AGE_W = 8;

  // Slot ages of the scheduled steps, in cycles after lanes.first (S + ALIGN_START)
  localparam int unsigned AGE_LAST_STUB = MAX_LINK_OBJ - 1;
  localparam int unsigned AGE_X_STEP = 1;
  localparam int unsigned AGE_WINDOW = 2;
  localparam int unsigned AGE_FILL_SETUP = FILL_LAT - 3;
  localparam int unsigned AGE_WRITE_COUNT = FILL_LAT;
  localparam int unsigned AGE_READ_SETUP = READOUT_START - ALIGN_START - 3;
  localparam int unsigned AGE_STAT = FRONT_STAT_CYCLE - ALIGN_START - 1;

  if (N_QPT < 8 || N_QPT > 32 || N_QPT % 2 != 0) begin : gen_qpt_check
    $error("dpf_tf_front: N_QPT must be even and from 8 to 32");
  end
  if (N_PHI < 16 || N_PHI > 64 || N_PHI != 2 ** ROW_W) begin : gen_phi_check
    $error("dpf_tf_front: N_PHI must be a power of two from 16 to 64");
  end
  if (N_STUBS < 16 || N_STUBS > MAX_LINK_OBJ) begin : gen_stubs_check
    $error("dpf_tf_front: N_STUBS must be from 16 to 64");
  end
  if (AGE_READ_SETUP + 1 <= AGE_LAST_STUB + FILL_LAT) begin : gen_schedule_check
    $error("dpf_tf_front: the readout would start before the last fill");
  end

  // Event slots
  logic [SLOTS-1:0] slot_active_q;
  logic [AGE_W-1:0] slot_age_q[SLOTS];
  logic [SLOTS-1:0] slot_bank_q;
  logic [SLOTS-1:0] slot_parity_q;
  logic [COUNT_W-1:0] slot_excess_q[SLOTS];
  logic [OVERFLOW_W-1:0] slot_overflow_q[SLOTS];
  logic [N_LANES-1:0][CAND_W-1:0] slot_candidates_q[SLOTS];
  logic [STORE_BUFFER_W-1:0] next_slot_q;
  logic next_parity_q;

  function automatic logic [SLOTS-1:0] slots_at(input logic [AGE_W-1:0] age);
    logic [SLOTS-1:0] found;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      found[s] = slot_active_q[s] && slot_age_q[s] == age;
    end
    return found;
  endfunction

  function automatic logic [STORE_BUFFER_W-1:0] slot_index(input logic [SLOTS-1:0] one_hot);
    logic [STORE_BUFFER_W-1:0] index;
    index = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      index = index | (one_hot[s] ? STORE_BUFFER_W'(s) : '0);
    end
    return index;
  endfunction

  logic [SLOTS-1:0] at_fill_setup;
  logic [SLOTS-1:0] at_write_count;
  logic [SLOTS-1:0] at_read_setup;
  logic [SLOTS-1:0] at_stat;

  assign at_fill_setup = slots_at(AGE_W'(AGE_FILL_SETUP));
  assign at_write_count = slots_at(AGE_W'(AGE_WRITE_COUNT));
  assign at_read_setup = slots_at(AGE_W'(AGE_READ_SETUP));
  assign at_stat = slots_at(AGE_W'(AGE_STAT));

  // Counts arriving for a slot
  logic [2:0] excess_q;
  logic [STORE_BUFFER_W-1:0] fill_slot_q;
  logic overflow_valid;
  logic [OVERFLOW_W-1:0] overflow_count;
  logic [STORE_BUFFER_W-1:0] overflow_slot;
  logic [N_LANES-1:0] lane_count_valid;
  logic [N_LANES-1:0][STORE_BUFFER_W-1:0] lane_count_slot;
  logic [N_LANES-1:0][CAND_W-1:0] lane_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_active_q <= '0;
      slot_age_q    <= '{default: '0};
      next_slot_q   <= '0;
      next_parity_q <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (slot_active_q[s]) begin
          slot_age_q[s] <= slot_age_q[s] + 1'b1;
          if (slot_age_q[s] == AGE_W'(AGE_STAT)) begin
            slot_active_q[s] <= 1'b0;
          end
        end
      end
      if (lanes.first) begin
        slot_active_q[next_slot_q] <= 1'b1;
        slot_age_q[next_slot_q] <= AGE_W'(1);
        slot_bank_q[next_slot_q] <= lanes.bank;
        slot_parity_q[next_slot_q] <= next_parity_q;
        next_slot_q <= (next_slot_q == STORE_BUFFER_W'(SLOTS - 1)) ? '0 : next_slot_q + 1'b1;
        next_parity_q <= ~next_parity_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (lanes.first && next_slot_q == STORE_BUFFER_W'(s)) begin
        slot_excess_q[s]   <= '0;
        slot_overflow_q[s] <= '0;
      end else begin
        if (fill_slot_q == STORE_BUFFER_W'(s)) begin
          slot_excess_q[s] <= slot_excess_q[s] + COUNT_W'(excess_q);
        end
        if (overflow_valid && overflow_slot == STORE_BUFFER_W'(s)) begin
          slot_overflow_q[s] <= slot_overflow_q[s] + overflow_count;
        end
      end
      for (int unsigned k = 0; k < N_LANES; k++) begin
        if (lane_count_valid[k] && lane_count_slot[k] == STORE_BUFFER_W'(s)) begin
          slot_candidates_q[s][k] <= lane_count[k];
        end
      end
    end
  end

  // Lane input
  logic [N_LAYERS-1:0] kept;
  logic [N_LAYERS-1:0] excess;
  logic [N_LAYERS-1:0] kept_q;
  logic [STUB_ID_W-1:0] id_q;
  dpf_tf_stub_t [N_LAYERS-1:0] stub_q;
  logic [N_LAYERS-1:0][STUB_BEND_W-1:0] bend_q;

  if (N_STUBS >= MAX_LINK_OBJ) begin : g_keep_all
    assign kept   = lanes.valid;
    assign excess = '0;
  end else begin : g_keep_some
    assign kept   = (lanes.index < STUB_ID_W'(N_STUBS)) ? lanes.valid : '0;
    assign excess = (lanes.index < STUB_ID_W'(N_STUBS)) ? '0 : lanes.valid;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      kept_q   <= '0;
      excess_q <= '0;
    end else begin
      kept_q   <= kept;
      excess_q <= 3'($countones(excess));
    end
    id_q <= lanes.index;
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
      stub_q[l].r   <= lanes.word[l][STUB_R_LSB+:STUB_R_W];
      stub_q[l].phi <= lanes.word[l][STUB_PHI_LSB+:STUB_PHI_W];
      stub_q[l].z   <= lanes.word[l][STUB_Z_LSB+:STUB_Z_W];
      bend_q[l]     <= lanes.word[l][STUB_BEND_LSB+:STUB_BEND_W];
    end
  end

  // Event configuration, each field taken just before its first use
  logic fill_bank_q;
  logic [15:0] kr_q;
  logic [STUB_R_W-1:0] r_t_q;
  logic [15:0] x_step_q;
  dpf_tf_window_t [N_LAYERS-1:0][BEND_ENTRIES-1:0] window_q;
  logic [2:0] min_layers_q;
  logic fill_clear_q;
  logic fill_buffer_q;
  logic [STORE_BUFFER_W-1:0] write_slot_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_slot_q  <= '0;
      write_slot_q <= '0;
    end else begin
      if (lanes.first) begin
        fill_slot_q <= next_slot_q;
      end
      if (|at_write_count) begin
        write_slot_q <= slot_index(at_write_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_clear_q <= 1'b0;
    end else begin
      fill_clear_q <= |at_fill_setup;
    end
    if (lanes.first) begin
      fill_bank_q <= lanes.bank;
      kr_q <= cfg.bank[lanes.bank].kr;
      r_t_q <= cfg.bank[lanes.bank].r_t;
    end
    if (|slots_at(AGE_W'(AGE_X_STEP))) begin
      x_step_q <= cfg.bank[fill_bank_q].x_step;
    end
    if (|slots_at(AGE_W'(AGE_WINDOW))) begin
      window_q <= cfg.bank[fill_bank_q].window;
    end
    if (|at_fill_setup) begin
      fill_buffer_q <= |(at_fill_setup & slot_parity_q);
      if (cfg.bank[fill_bank_q].min_layers < 3'(MIN_LAYERS_LOW)) begin
        min_layers_q <= 3'(MIN_LAYERS_LOW);
      end else if (cfg.bank[fill_bank_q].min_layers > 3'd6) begin
        min_layers_q <= 3'(MIN_LAYERS_HIGH);
      end else begin
        min_layers_q <= cfg.bank[fill_bank_q].min_layers;
      end
    end
  end

  // Stub store
  dpf_tf_stub_store #(
      .N_STUBS(N_STUBS)
  ) u_stub_store (
      .clk(clk),
      .write_valid(kept_q),
      .write_buffer(fill_slot_q),
      .write_id(id_q),
      .write_stub(stub_q),
      .fetch0(fetch0),
      .fetch1(fetch1)
  );

  // Hough fill terms per layer
  logic [N_LAYERS-1:0][N_QPT-1:0] stub_low;
  logic [N_LAYERS-1:0][N_QPT-1:0] stub_high;
  logic [N_LAYERS-1:0][N_QPT-1:0][ROW_W-1:0] stub_row;
  logic [N_LAYERS-1:0][STUB_ID_W-1:0] stub_id;

  for (genvar l = 0; l < N_LAYERS; l++) begin : g_layer
    dpf_tf_hough_stub #(
        .N_QPT(N_QPT),
        .N_PHI(N_PHI)
    ) u_stub (
        .clk(clk),
        .rst(rst),
        .in_valid(kept_q[l]),
        .in_id(id_q),
        .in_r(stub_q[l].r),
        .in_phi(stub_q[l].phi),
        .in_bend(bend_q[l]),
        .kr(kr_q),
        .r_t(r_t_q),
        .x_step(x_step_q),
        .window(window_q[l]),
        .fill_low(stub_low[l]),
        .fill_high(stub_high[l]),
        .fill_row(stub_row[l]),
        .fill_id(stub_id[l])
    );
  end

  // Hough columns
  // Each column registers its own read buffer select, so one flop never drives the cell multiplexers of the
  // whole array, and synthesis cannot merge the copies because each lies in its own column.
  logic read_load;
  logic read_parity;
  logic [N_QPT-1:0] column_read_buffer;
  logic [N_QPT-1:0] column_select;
  logic [N_PHI-1:0] column_rows[N_QPT];
  logic [N_QPT-1:0] column_nonempty;
  dpf_tf_cell_t [N_LAYERS-1:0] column_cells[N_QPT][N_PHI];
  logic [N_QPT-1:0][2*N_LAYERS-1:0] column_overflow;

  for (genvar c = 0; c < N_QPT; c++) begin : g_column
    logic [N_LAYERS-1:0] low;
    logic [N_LAYERS-1:0] high;
    logic [N_LAYERS-1:0][ROW_W-1:0] row;

    for (genvar l = 0; l < N_LAYERS; l++) begin : g_layer
      assign low[l]  = stub_low[l][c];
      assign high[l] = stub_high[l][c];
      assign row[l]  = stub_row[l][c];
    end

    dpf_tf_hough_column #(
        .N_PHI(N_PHI)
    ) u_column (
        .clk(clk),
        .rst(rst),
        .fill_low(low),
        .fill_high(high),
        .fill_row(row),
        .fill_id(stub_id),
        .fill_clear(fill_clear_q),
        .fill_buffer(fill_buffer_q),
        .min_layers(min_layers_q),
        .overflow_low(column_overflow[c][N_LAYERS-1:0]),
        .overflow_high(column_overflow[c][2*N_LAYERS-1:N_LAYERS]),
        .read_load(read_load),
        .read_parity(read_parity),
        .read_buffer(column_read_buffer[c]),
        .read_select(column_select[c]),
        .read_rows(column_rows[c]),
        .read_nonempty(column_nonempty[c]),
        .read_cells(column_cells[c])
    );
  end

  // Overflow count
  // The count runs every cycle. Columns raise overflow bits only while they fill, so between fills it adds zero to
  // the slot of the last write.
  dpf_tf_hough_count #(
      .WIDTH  (2 * N_LAYERS * N_QPT),
      .COUNT_W(OVERFLOW_W),
      .TAG_W  (STORE_BUFFER_W)
  ) u_overflow_count (
      .clk(clk),
      .rst(rst),
      .in_valid(1'b1),
      .in_bits(column_overflow),
      .in_tag(write_slot_q),
      .out_valid(overflow_valid),
      .out_count(overflow_count),
      .out_tag(overflow_slot)
  );

  // Readout lanes, lane 0 walking down from column HALF - 1 and lane 1 up from column HALF
  logic read_init_q;
  logic [STORE_BUFFER_W-1:0] read_store_buffer_q;
  logic read_bank_q;

  assign read_load = |at_read_setup;
  assign read_parity = |(at_read_setup & slot_parity_q);

  always_ff @(posedge clk) begin
    if (rst) begin
      read_init_q <= 1'b0;
    end else begin
      read_init_q <= |at_read_setup;
    end
    if (|at_read_setup) begin
      read_store_buffer_q <= slot_index(at_read_setup);
      read_bank_q <= |(at_read_setup & slot_bank_q);
    end
  end

  for (genvar k = 0; k < N_LANES; k++) begin : g_lane
    logic [N_PHI-1:0] rows[HALF];
    logic [HALF-1:0] nonempty;
    logic [HALF-1:0] select;
    dpf_tf_cell_t [N_LAYERS-1:0] cells[HALF][N_PHI];

    for (genvar j = 0; j < HALF; j++) begin : g_walk
      localparam int unsigned COLUMN = (k == 0) ? HALF - 1 - j : HALF + j;
      assign rows[j] = column_rows[COLUMN];
      assign nonempty[j] = column_nonempty[COLUMN];
      assign cells[j] = column_cells[COLUMN];
      assign column_select[COLUMN] = select[j];
    end

    if (k == 0) begin : g_down
      dpf_tf_readout #(
          .N_COLUMNS(HALF),
          .N_PHI(N_PHI),
          .FIRST_COLUMN(HALF - 1),
          .DESCENDING(1'b1)
      ) u_readout (
          .clk(clk),
          .rst(rst),
          .init(read_init_q),
          .init_store_buffer(read_store_buffer_q),
          .init_bank(read_bank_q),
          .rows(rows),
          .nonempty(nonempty),
          .cells(cells),
          .select(select),
          .cand(cand0),
          .count_valid(lane_count_valid[k]),
          .count_buffer(lane_count_slot[k]),
          .count(lane_count[k])
      );
    end else begin : g_up
      dpf_tf_readout #(
          .N_COLUMNS(HALF),
          .N_PHI(N_PHI),
          .FIRST_COLUMN(HALF),
          .DESCENDING(1'b0)
      ) u_readout (
          .clk(clk),
          .rst(rst),
          .init(read_init_q),
          .init_store_buffer(read_store_buffer_q),
          .init_bank(read_bank_q),
          .rows(rows),
          .nonempty(nonempty),
          .cells(cells),
          .select(select),
          .cand(cand1),
          .count_valid(lane_count_valid[k]),
          .count_buffer(lane_count_slot[k]),
          .count(lane_count[k])
      );
    end
  end

  // Event counts
  always_ff @(posedge clk) begin
    if (rst) begin
      front.valid <= 1'b0;
    end else begin
      front.valid <= |at_stat;
    end
    front.excess   <= '0;
    front.overflow <= '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (at_stat[s]) begin
        front.excess   <= slot_excess_q[s];
        front.overflow <= slot_overflow_q[s];
      end
    end
    for (int unsigned k = 0; k < N_LANES; k++) begin
      logic [CAND_W-1:0] candidates;
      candidates = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        candidates = candidates | (at_stat[s] ? slot_candidates_q[s][k] : '0);
      end
      front.candidates[k] <= candidates;
      front.truncated[k]  <= (candidates > CAND_W'(LANE_TRACKS)) ? candidates - CAND_W'(LANE_TRACKS) : '0;
    end
  end

endmodule
