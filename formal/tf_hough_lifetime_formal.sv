// Formal wrapper of dpf_tf_front for the lifetime of the Hough column buffers
module tf_hough_lifetime_formal
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT   = 8,
    parameter int unsigned N_PHI   = 16,
    parameter int unsigned N_STUBS = 16
) (
    input logic clk,
    input logic rst,
    input logic first,
    input logic [N_LAYERS-1:0] valid,
    input logic bank,
    input dpf_tf_cfg_t [1:0] cfg_bank
);

  // Event ages of the schedule, counted from lanes.first as 0
  localparam int unsigned AGE_CLEAR = FILL_LAT - 1;
  localparam int unsigned AGE_FIRST_WRITE = FILL_LAT;
  localparam int unsigned AGE_LAST_WRITE = MAX_LINK_OBJ - 1 + FILL_LAT;
  localparam int unsigned AGE_THRESHOLD = READOUT_START - ALIGN_START - 2;
  localparam int unsigned AGE_READ_END = AGE_THRESHOLD + 1 + LANE_TRACKS;
  localparam int unsigned AGE_W = 8;

  logic started;

  dpf_lane_if #(.LINKS(N_LAYERS)) lanes ();
  dpf_tf_cfg_if cfg ();
  dpf_tf_cand_if cand0 ();
  dpf_tf_cand_if cand1 ();
  dpf_tf_fetch_if fetch0 ();
  dpf_tf_fetch_if fetch1 ();
  dpf_tf_front_if front ();

  dpf_tf_front #(
      .N_QPT  (N_QPT),
      .N_PHI  (N_PHI),
      .N_STUBS(N_STUBS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .lanes(lanes),
      .cfg(cfg),
      .cand0(cand0),
      .cand1(cand1),
      .fetch0(fetch0),
      .fetch1(fetch1),
      .front(front)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Environment
  // The event builder raises lanes.first at index 0 at least a slot after the last one, and stub i of any layer
  // comes i cycles later (event builder checker). Stub words and the configuration are free, and the stub pipeline
  // arithmetic is cut in the job, so any column can take any stub.
  logic seen_q;
  logic [AGE_W-1:0] age_q;
  logic parity_q;

  always_comb begin
    if (!started) assume (rst);
    if (first && seen_q) assume (age_q >= AGE_W'(SLOT_CYCLES));
    if (valid != '0 && !first) assume (seen_q && age_q < AGE_W'(MAX_LINK_OBJ));
  end

  assign lanes.first = first;
  assign lanes.last  = seen_q && age_q == AGE_W'(MAX_LINK_OBJ - 1);
  assign lanes.index = first ? '0 : 6'(age_q);
  assign lanes.valid = valid;
  assign lanes.bank  = bank;
  assign cfg.bank[0] = cfg_bank[0];
  assign cfg.bank[1] = cfg_bank[1];

  always_comb begin
    lanes.word = '0;
    lanes.event_id = '0;
    lanes.bx = '0;
    lanes.epoch = '0;
    lanes.id_learned = 1'b0;
    lanes.link_flags = '0;
    lanes.timing_err = 1'b0;
    lanes.drops = '0;
    lanes.major_valid = 1'b0;
    lanes.major_id = '0;
    fetch0.buffer = '0;
    fetch0.id = '0;
    fetch1.buffer = '0;
    fetch1.id = '0;
  end

  // Reference schedule
  // Event n takes Hough buffer n mod 2. We keep the age of the latest event of each parity and of the event
  // before those two, since at most three events are younger than the end of a readout.
  logic [STORE_BUFFER_W-1:0] slot_q;
  logic [1:0] events_q;
  logic [AGE_W-1:0] older_age_q;
  logic [1:0][AGE_W-1:0] buffer_age_q;
  logic [1:0] buffer_seen_q;
  logic [1:0] locked;
  logic [1:0] filling;
  logic [1:0] clearing;

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_q <= 1'b0;
      age_q <= '0;
      parity_q <= 1'b0;
      slot_q <= '0;
      events_q <= '0;
      buffer_seen_q <= '0;
      buffer_age_q <= '0;
      older_age_q <= '0;
    end else begin
      if (first) begin
        seen_q <= 1'b1;
        age_q <= AGE_W'(1);
        parity_q <= !parity_q;
        if (seen_q) slot_q <= (slot_q == STORE_BUFFER_W'(STORE_BUFFERS - 1)) ? '0 : slot_q + 1'b1;
        if (events_q != 2'd3) events_q <= events_q + 1'b1;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      // The previous event becomes the one before it
      if (first) older_age_q <= (buffer_age_q[parity_q] == '1) ? '1 : buffer_age_q[parity_q] + 1'b1;
      else if (older_age_q != '1) older_age_q <= older_age_q + 1'b1;
      for (int unsigned b = 0; b < 2; b++) begin
        if (first && parity_q == 1'(b)) begin
          buffer_seen_q[b] <= 1'b1;
          buffer_age_q[b]  <= AGE_W'(1);
        end else if (buffer_age_q[b] != '1) begin
          buffer_age_q[b] <= buffer_age_q[b] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      locked[b] = buffer_seen_q[b] && buffer_age_q[b] >= AGE_W'(AGE_THRESHOLD) &&
          buffer_age_q[b] <= AGE_W'(AGE_READ_END);
      if (events_q == 2'd3 && b == 32'(!parity_q) && older_age_q >= AGE_W'(AGE_THRESHOLD) &&
          older_age_q <= AGE_W'(AGE_READ_END)) begin
        locked[b] = 1'b1;
      end
      filling[b] = buffer_seen_q[b] && buffer_age_q[b] >= AGE_W'(AGE_FIRST_WRITE) &&
          buffer_age_q[b] <= AGE_W'(AGE_LAST_WRITE);
      clearing[b] = buffer_seen_q[b] && buffer_age_q[b] == AGE_W'(AGE_CLEAR);
    end
  end

  // Column buffer selects, as each column registers them
  logic [N_QPT-1:0] column_buffer;
  logic [N_QPT-1:0] column_clear;
  logic [N_QPT-1:0] column_fill;
  logic [N_QPT-1:0][2:0] column_min_layers;
  logic [N_QPT-1:0][1:0][2:0] last_min_layers_q;

  for (genvar c = 0; c < N_QPT; c++) begin : g_column
    assign column_buffer[c] = dut.g_column[c].u_column.buffer_q;
    assign column_clear[c] = dut.g_column[c].u_column.clear_q;
    assign column_fill[c] = dut.g_column[c].u_column.low_q != '0 || dut.g_column[c].u_column.high_q != '0;
    assign column_min_layers[c] = dut.g_column[c].u_column.min_layers_q;

    // The candidate bits of the fill buffer are recomputed in every cycle from its cells and min_layers
    always_ff @(posedge clk) begin
      last_min_layers_q[c][column_buffer[c]] <= column_min_layers[c];
    end
  end

  // Invariants
  // These tie the front's slots, fill pipeline and column registers to the reference schedule, so that induction
  // closes at a short depth. The latest event has parity !parity_q and the one before it parity_q.
  localparam int unsigned AGE_FILL_SETUP = FILL_LAT - 3;
  localparam int unsigned AGE_STAT = FRONT_STAT_CYCLE - ALIGN_START - 1;
  localparam int unsigned STAGES = 6;

  logic latest;
  logic previous;
  logic previous_seen;
  logic [STORE_BUFFER_W-1:0] previous_slot;
  logic expected_fill_buffer;
  logic expected_column_buffer;
  logic expected_read_buffer;
  logic [STAGES-1:0] stage_open;

  assign latest = !parity_q;
  assign previous = parity_q;
  assign previous_seen = buffer_seen_q[previous];
  assign previous_slot = (slot_q == '0) ? STORE_BUFFER_W'(STORE_BUFFERS - 1) : slot_q - 1'b1;

  // Buffer a register holds when the latest event set it at the given age, or else the event before it. Only the
  // read buffer is reset, so the others are free until the first event sets them.
  function automatic logic buffer_from(input logic [AGE_W-1:0] age);
    if (seen_q && age_q >= age) return latest;
    if (previous_seen) return previous;
    return 1'b0;
  endfunction

  function automatic logic buffer_known(input logic [AGE_W-1:0] age);
    return (seen_q && age_q >= age) || previous_seen;
  endfunction

  assign expected_fill_buffer   = buffer_from(AGE_W'(AGE_FILL_SETUP + 1));
  assign expected_column_buffer = buffer_from(AGE_W'(AGE_CLEAR));
  // The event before the previous one is read when the previous one was too close to reach its threshold yet
  always_comb begin
    if (seen_q && age_q >= AGE_W'(AGE_THRESHOLD)) expected_read_buffer = latest;
    else if (previous_seen && buffer_age_q[previous] >= AGE_W'(AGE_THRESHOLD)) expected_read_buffer = previous;
    else if (events_q == 2'd3) expected_read_buffer = latest;
    else expected_read_buffer = 1'b0;
  end

  // Fill pipeline stages: kept_q, the three stub stages, the stub outputs and the column inputs
  logic [STAGES-1:0] stage_valid;

  always_comb begin
    stage_valid[0] = dut.kept_q != '0;
    stage_valid[1] = 1'b0;
    stage_valid[2] = 1'b0;
    stage_valid[3] = 1'b0;
    stage_valid[4] = dut.stub_low != '0 || dut.stub_high != '0;
    stage_valid[5] = column_fill != '0;
    for (int unsigned j = 0; j < STAGES; j++) begin
      stage_open[j] = 1'b0;
      for (int unsigned b = 0; b < 2; b++) begin
        if (buffer_seen_q[b] && 32'(buffer_age_q[b]) >= j + 1 && 32'(buffer_age_q[b]) <= MAX_LINK_OBJ + j) begin
          stage_open[j] = 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < N_LAYERS; l++) begin : g_stage
    always_comb begin
      if (started && !rst) begin
        if (dut.g_layer[l].u_stub.valid_1) assert (stage_open[1]);
        if (dut.g_layer[l].u_stub.valid_2) assert (stage_open[2]);
        if (dut.g_layer[l].u_stub.valid_3) assert (stage_open[3]);
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
      for (int unsigned j = 0; j < STAGES; j++) begin
        if (stage_valid[j]) assert (stage_open[j]);
      end
      assert (dut.next_parity_q == parity_q);
      assert (dut.fill_clear_q == ((buffer_seen_q[0] && buffer_age_q[0] == AGE_W'(AGE_FILL_SETUP + 1)) ||
                                   (buffer_seen_q[1] && buffer_age_q[1] == AGE_W'(AGE_FILL_SETUP + 1))));
      if (buffer_known(AGE_W'(AGE_FILL_SETUP + 1))) assert (dut.fill_buffer_q == expected_fill_buffer);
      assert (dut.column_read_buffer == {N_QPT{expected_read_buffer}});
      for (int unsigned c = 0; c < N_QPT; c++) begin
        if (buffer_known(AGE_W'(AGE_CLEAR))) assert (column_buffer[c] == expected_column_buffer);
        assert (column_clear[c] == (clearing[0] || clearing[1]));
        if (seen_q && age_q != AGE_W'(AGE_FILL_SETUP + 1)) assert (column_min_layers[c] == dut.min_layers_q);
        if (buffer_known(AGE_W'(AGE_CLEAR + 1)) && !(seen_q && age_q == AGE_W'(AGE_CLEAR))) begin
          assert (last_min_layers_q[c][column_buffer[c]] == column_min_layers[c]);
        end
      end
      if (seen_q) begin
        assert (buffer_seen_q[latest] && buffer_age_q[latest] == age_q);
        assert (previous_seen == (events_q >= 2'd2) && events_q != '0);
        if (events_q != 2'd3) assert (32'(slot_q) == 32'(events_q) - 1);
        if (events_q == 2'd3 && older_age_q != '1 && buffer_age_q[previous] != '1) begin
          assert (32'(older_age_q) >= 32'(buffer_age_q[previous]) + SLOT_CYCLES);
        end
        if (events_q == 2'd3 && older_age_q <= AGE_W'(AGE_STAT)) begin
          assert (dut.slot_active_q[dut.next_slot_q] && dut.slot_age_q[dut.next_slot_q] == older_age_q &&
                  dut.slot_parity_q[dut.next_slot_q] == latest);
        end
        if (previous_seen && buffer_age_q[previous] != '1) begin
          assert (32'(buffer_age_q[previous]) >= 32'(age_q) + SLOT_CYCLES);
        end
        assert (dut.next_slot_q == ((slot_q == STORE_BUFFER_W'(STORE_BUFFERS - 1)) ? '0 : slot_q + 1'b1));
        assert (32'(slot_q) < STORE_BUFFERS);
        if (age_q <= AGE_W'(AGE_STAT)) begin
          assert (dut.slot_active_q[slot_q] && dut.slot_age_q[slot_q] == age_q && dut.slot_parity_q[slot_q] == latest);
        end else begin
          assert (!dut.slot_active_q[slot_q]);
        end
        if (previous_seen && buffer_age_q[previous] <= AGE_W'(AGE_STAT)) begin
          assert (dut.slot_active_q[previous_slot] && dut.slot_age_q[previous_slot] == buffer_age_q[previous] &&
                  dut.slot_parity_q[previous_slot] == previous);
        end else begin
          assert (!dut.slot_active_q[previous_slot]);
        end
        for (int unsigned s = 0; s < STORE_BUFFERS; s++) begin
          if (STORE_BUFFER_W'(s) != slot_q && STORE_BUFFER_W'(s) != previous_slot && dut.slot_active_q[s]) begin
            assert (32'(dut.slot_age_q[s]) >= 2 * SLOT_CYCLES && dut.slot_age_q[s] <= AGE_W'(AGE_STAT));
          end
        end
      end else begin
        assert (dut.slot_active_q == '0 && dut.next_slot_q == '0);
        assert (buffer_seen_q == '0 && !parity_q && slot_q == '0 && events_q == '0);
      end
    end
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      for (int unsigned c = 0; c < N_QPT; c++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (column_buffer[c] == 1'(b)) begin
            // No write or clear of a buffer from its threshold cycle to the end of its readout
            if (locked[b]) assert (!column_clear[c] && !column_fill[c]);
            // and no change of min_layers while it would still recompute its candidate bits
            if (locked[b]) assert (column_min_layers[c] == last_min_layers_q[c][b]);
            // Writes and the clear land in the event's own buffer, the clear first
            if (column_fill[c]) assert (filling[b] && !column_clear[c]);
            if (column_clear[c]) assert (clearing[b]);
          end
        end
        // The readout reads the locked buffer
        for (int unsigned b = 0; b < 2; b++) begin
          if (locked[b]) assert (dut.column_read_buffer[c] == 1'(b));
        end
      end
      assert (dut.read_init_q == ((locked[0] && buffer_age_q[0] == AGE_W'(AGE_THRESHOLD)) ||
                                  (locked[1] && buffer_age_q[1] == AGE_W'(AGE_THRESHOLD))));
    end
  end

endmodule
