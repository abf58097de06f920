// Formal wrapper of dpf_tf_output
module tf_output_formal
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic start,
    input logic valid,
    input logic [1:0] outcome,
    input logic pick
);

  localparam int unsigned HEADER_DELAY = HEADER_CYCLE - READOUT_START - FIT_LAT;
  localparam int unsigned PEAK = LANE_TRACKS + HEADER_DELAY - 1 - SLOT_CYCLES;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned OCCUPANCY_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(OUT_FIFO_DEPTH);

  logic started;
  logic frame_start;
  logic [TRACKS_W-1:0] kept;
  logic [TRACKS_W-1:0] rejected;
  logic [TRACKS_W-1:0] duplicates;
  logic out_valid;
  logic out_eoe;
  logic [63:0] out_data;

  dpf_tf_track_if track ();

  dpf_tf_output dut (
      .clk(clk),
      .rst(rst),
      .track(track),
      .frame_start(frame_start),
      .frame_header('0),
      .kept(kept),
      .rejected(rejected),
      .duplicates(duplicates),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Environment
  // The fit lane sends an event's results from its start without a gap, at most 64 of them and each with exactly
  // one outcome, and starts are at least a slot apart (fit lane checker). The status unit starts the frame
  // HEADER_DELAY - 1 cycles after the start, which the wrapper does itself. At most two frames are due at once.
  logic [AGE_W-1:0] age_q;
  logic seen_q;
  logic valid_q;
  logic token;
  logic [1:0][AGE_W-1:0] due_q;

  always_comb begin
    if (!started) assume (rst);
    if (start && seen_q) assume (age_q >= AGE_W'(SLOT_CYCLES));
    if (valid && !start) assume (valid_q && age_q < AGE_W'(LANE_TRACKS));
    if (valid && !start) assume (seen_q);
    if (valid) assume (outcome != 2'd3);
  end

  assign track.start = start;
  assign track.valid = valid;
  assign track.kept = valid && outcome == 2'd0;
  assign track.rejected = valid && outcome == 2'd1;
  assign track.duplicate = valid && outcome == 2'd2;
  assign track.word = '0;
  assign frame_start = due_q[0] == AGE_W'(HEADER_DELAY - 1) || due_q[1] == AGE_W'(HEADER_DELAY - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_q  <= 1'b0;
      age_q   <= '0;
      valid_q <= 1'b0;
      due_q   <= '0;
    end else begin
      valid_q <= valid;
      if (start) begin
        seen_q <= 1'b1;
        age_q  <= AGE_W'(1);
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (due_q[k] != '0) due_q[k] <= (due_q[k] == AGE_W'(HEADER_DELAY - 1)) ? '0 : due_q[k] + 1'b1;
      end
      if (start) begin
        if (due_q[0] == '0 || due_q[0] == AGE_W'(HEADER_DELAY - 1)) due_q[0] <= AGE_W'(1);
        else due_q[1] <= AGE_W'(1);
      end
    end
  end

  // Reference counts of the event in its result window, and of the event whose frame is sent
  logic [TRACKS_W-1:0] kept_q;
  logic [TRACKS_W-1:0] rejected_q;
  logic [TRACKS_W-1:0] duplicates_q;
  logic closed_q;
  logic header;
  logic write;

  assign write = track.kept;

  always_ff @(posedge clk) begin
    if (rst) begin
      kept_q <= '0;
      rejected_q <= '0;
      duplicates_q <= '0;
      closed_q <= 1'b0;
      header <= 1'b0;
    end else begin
      if (start) begin
        kept_q <= TRACKS_W'(track.kept);
        rejected_q <= TRACKS_W'(track.rejected);
        duplicates_q <= TRACKS_W'(track.duplicate);
      end else begin
        kept_q <= kept_q + TRACKS_W'(track.kept);
        rejected_q <= rejected_q + TRACKS_W'(track.rejected);
        duplicates_q <= duplicates_q + TRACKS_W'(track.duplicate);
      end
      if (start) closed_q <= 1'b0;
      else if (seen_q && age_q == AGE_W'(LANE_TRACKS)) closed_q <= 1'b1;
      header <= frame_start;
    end
  end

  // Counts of the last closed event, and the frame being read
  logic [TRACKS_W-1:0] closed_kept_q;
  logic [TRACKS_W-1:0] frame_kept_q;
  logic [AGE_W-1:0] frame_age_q;
  logic frame_seen_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      closed_kept_q <= '0;
      frame_kept_q  <= '0;
      frame_age_q   <= '0;
      frame_seen_q  <= 1'b0;
    end else begin
      if (seen_q && !start && age_q == AGE_W'(LANE_TRACKS - 1)) closed_kept_q <= kept_q + TRACKS_W'(track.kept);
      if (frame_start) begin
        frame_seen_q <= 1'b1;
        frame_kept_q <= closed_kept_q;
        frame_age_q  <= AGE_W'(1);
      end else if (frame_age_q != '1) begin
        frame_age_q <= frame_age_q + 1'b1;
      end
    end
  end

  // Occupancy from the enables
  logic [OCCUPANCY_W-1:0] occupancy_q;

  always_ff @(posedge clk) begin
    if (rst) occupancy_q <= '0;
    else occupancy_q <= occupancy_q + OCCUPANCY_W'(dut.write_enable) - OCCUPANCY_W'(dut.read_enable);
  end

  // Tracked word
  // One kept result is picked at random, and we count the words written before it that have not left the link.
  // It must be the track word that leaves when that count is zero, so no word is lost, repeated or reordered.
  logic [OCCUPANCY_W-1:0] in_flight_q;
  logic [OCCUPANCY_W-1:0] ahead_q;
  logic tracking_q;
  logic [PTR_W-1:0] token_address_q;
  logic [1:0][PTR_W-1:0] read_address_q;
  logic leaving;

  assign leaving = out_valid && !header;
  assign token   = write && pick && !tracking_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight_q <= '0;
      tracking_q  <= 1'b0;
    end else begin
      in_flight_q <= in_flight_q + OCCUPANCY_W'(write) - OCCUPANCY_W'(leaving);
      if (token) begin
        tracking_q <= 1'b1;
        ahead_q <= in_flight_q - OCCUPANCY_W'(leaving);
        token_address_q <= dut.u_fifo.write_address;
      end else if (tracking_q) begin
        if (leaving) begin
          if (ahead_q == '0) tracking_q <= 1'b0;
          else ahead_q <= ahead_q - 1'b1;
        end
      end
    end
    if (dut.u_fifo.read_enable) read_address_q[0] <= dut.u_fifo.read_address;
    read_address_q[1] <= read_address_q[0];
  end

  // Invariants
  // These tie the unit's registers to the reference schedule, so that induction closes at a short depth. The words
  // not yet read are those left of the frame being read and those of every event whose frame has not started.
  logic [OCCUPANCY_W-1:0] unread;
  logic [OCCUPANCY_W-1:0] frame_left;
  int unsigned results;

  always_comb begin
    frame_left = (frame_seen_q && 32'(frame_age_q) < 32'(frame_kept_q)) ?
        OCCUPANCY_W'(frame_kept_q) - OCCUPANCY_W'(frame_age_q) : '0;
    unread = OCCUPANCY_W'(dut.reads_left_q);
    for (int unsigned k = 0; k < 2; k++) begin
      if (due_q[k] != '0) unread = unread + OCCUPANCY_W'(due_q[k] == age_q ? kept_q : closed_kept_q);
    end
    results = 32'(kept_q) + 32'(rejected_q) + 32'(duplicates_q);
  end

  always_comb begin
    if (started && !rst) begin
      assert (dut.window_q == (seen_q && age_q >= AGE_W'(1) && age_q < AGE_W'(LANE_TRACKS)));
      if (dut.window_q) assert (dut.index_q == 6'(age_q));
      if (seen_q) begin
        assert (dut.kept_q == kept_q && dut.rejected_q == rejected_q && dut.duplicates_q == duplicates_q);
        assert (results <= 32'(age_q) && results <= LANE_TRACKS);
        assert (closed_q == (age_q > AGE_W'(LANE_TRACKS)));
      end
      assert (dut.kept == closed_kept_q && 32'(closed_kept_q) <= LANE_TRACKS);
      assert (32'(frame_kept_q) <= LANE_TRACKS);
      assert (OCCUPANCY_W'(dut.reads_left_q) == frame_left);
      assert (occupancy_q == unread);
      assert (dut.read_q == (frame_seen_q && frame_age_q >= AGE_W'(1) && frame_age_q <= AGE_W'(frame_kept_q)));
      assert (dut.out_valid_q == (frame_seen_q && frame_age_q >= AGE_W'(1) &&
                                  32'(frame_age_q) <= 32'(frame_kept_q) + 1));
      assert (dut.out_eoe_q == (frame_seen_q && 32'(frame_age_q) == 32'(frame_kept_q) + 1));
      assert (header == (frame_seen_q && frame_age_q == AGE_W'(1)));
      if (frame_seen_q) assert (frame_age_q >= AGE_W'(1));
      for (int unsigned k = 0; k < 2; k++) begin
        if (frame_seen_q && due_q[k] != '0) assert (32'(frame_age_q) + HEADER_DELAY - SLOT_CYCLES >= 32'(due_q[k]));
      end

      // Frames due: the latest event's and at most one older one, at least a slot older
      if (seen_q && age_q <= AGE_W'(HEADER_DELAY - 1)) assert (due_q[0] == age_q || due_q[1] == age_q);
      for (int unsigned k = 0; k < 2; k++) begin
        assert (due_q[k] <= AGE_W'(HEADER_DELAY - 1));
        if (due_q[k] != '0) assert (seen_q);
        if (due_q[k] != '0 && due_q[k] != age_q) assert (32'(due_q[k]) >= 32'(age_q) + SLOT_CYCLES);
      end
      if (due_q[0] != '0 && due_q[1] != '0) assert (due_q[0] != due_q[1]);
      if (!seen_q) assert (due_q == '0 && !frame_seen_q && !dut.window_q);
      if (seen_q && age_q >= AGE_W'(HEADER_DELAY) && age_q < AGE_W'(200)) begin
        assert (frame_seen_q && frame_age_q == age_q - AGE_W'(HEADER_DELAY - 1) && frame_kept_q == closed_kept_q);
      end
      if (seen_q && age_q < AGE_W'(HEADER_DELAY) && frame_seen_q) begin
        assert (32'(frame_age_q) + HEADER_DELAY - SLOT_CYCLES >= 32'(age_q));
      end

      // Tracked word: on the link, in the read register or in its FIFO entry
      assert (in_flight_q == occupancy_q + OCCUPANCY_W'(dut.read_q) + OCCUPANCY_W'(leaving));
      if (tracking_q && ahead_q >= OCCUPANCY_W'(dut.read_q) + OCCUPANCY_W'(leaving)) begin
        assert (PTR_W'(token_address_q - dut.read_ptr_q) ==
                PTR_W'(ahead_q - OCCUPANCY_W'(dut.read_q) - OCCUPANCY_W'(leaving)));
      end
      if (tracking_q && dut.read_q && ahead_q == OCCUPANCY_W'(leaving)) assert (read_address_q[0] == token_address_q);
      if (dut.read_q) assert (read_address_q[0] == dut.read_ptr_q - 1'b1);
      if (leaving) assert (read_address_q[1] == read_address_q[0] - PTR_W'(dut.read_q));
    end
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      // FIFO bounds
      assert (occupancy_q <= OCCUPANCY_W'(PEAK));
      assert (PTR_W'(dut.write_ptr_q - dut.read_ptr_q) == PTR_W'(occupancy_q));
      if (dut.read_enable) assert (occupancy_q != '0);

      // Order, no loss and no repeat
      if (tracking_q) assert (ahead_q < in_flight_q);
      // The RAM is a plain array, so we follow the tracked word's entry: nothing is written over it before it
      // leaves, and it is read exactly once, for the track word that leaves when no word is ahead of it.
      if (tracking_q && dut.u_fifo.write_enable) assert (dut.u_fifo.write_address != token_address_q);
      if (leaving && tracking_q && ahead_q == '0) assert (read_address_q[1] == token_address_q);
      if (leaving && tracking_q && ahead_q != '0) assert (read_address_q[1] != token_address_q);
      if (frame_start) assert (!dut.read_q);
      if (header) assert (out_valid);
      if (out_valid && !header) assert (in_flight_q != '0);

      // Lane counts, one per fitted result of the window
      if (closed_q) begin
        assert (kept == kept_q && rejected == rejected_q && duplicates == duplicates_q);
      end
    end
  end

endmodule
