// The event builder joins the link receivers to one aligned object stream per event.
// Accepted objects wait in a small FIFO per link and leave together, object i of every link in cycle S + 17 + i, with
// the event tag. Drops, link flags and the timing error are summed per slot parity and handed over with the last
// index in S + 80. At the end of each header window we vote on the well-formed header IDs to learn the expected ID.
module dpf_event_builder
  import dpf_base_pkg::*;
#(
    parameter int unsigned LINKS = 5,
    parameter logic [LINKS-1:0][HDR_TYPE_W-1:0] LINK_TYPES = {TYPE_MU, TYPE_EM, TYPE_HAD, TYPE_TRACK, TYPE_TRACK},
    parameter int unsigned VOTE = 3
) (
    input logic clk,
    input logic rst,

    input logic [LINKS-1:0] link_valid,
    input logic [LINKS-1:0] link_eoe,
    input logic [LINKS-1:0][63:0] link_data,

    dpf_timing_if.sink tim,
    dpf_lane_if.source lanes,
    output logic id_learned
);

  localparam int unsigned ENTRY_W = 1 + 6 + 64;
  localparam int unsigned FIFO_DEPTH = LINK_WINDOW + 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned VOTES_W = $clog2(LINKS + 1);

  typedef struct packed {
    logic parity;
    logic [5:0] index;
    logic [63:0] word;
  } entry_t;

  logic parity;
  logic window_end;
  logic align_start;

  assign parity = tim.slot_count[0];
  assign window_end = tim.running && (tim.slot_cycle == 7'(LINK_WINDOW));
  assign align_start = tim.running && (tim.slot_cycle == 7'(ALIGN_START - 1));

  // Expected event ID state
  logic learned_q;
  logic [EVENT_ID_W-1:0] expected_q;

  // Link receivers and deskew FIFOs
  logic [LINKS-1:0] rx_push;
  logic [LINKS-1:0][63:0] rx_word;
  logic [LINKS-1:0] rx_push_parity;
  logic [LINKS-1:0][5:0] rx_push_index;
  logic [LINKS-1:0] rx_drop;
  logic [LINKS-1:0] rx_drop_parity;
  logic [LINKS-1:0][1:0][2:0] rx_flags;
  logic [LINKS-1:0] header_ok;
  logic [LINKS-1:0][EVENT_ID_W-1:0] header_id;

  logic [LINKS-1:0] fifo_pop;
  logic [LINKS-1:0] fifo_valid;
  entry_t [LINKS-1:0] fifo_head;
  // Occupancy is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINKS-1:0][FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < LINKS; l++) begin : gen_link
    entry_t push_entry;

    dpf_link_rx #(
        .HDR_TYPE(LINK_TYPES[l])
    ) u_rx (
        .clk(clk),
        .rst(rst),
        .valid(link_valid[l]),
        .eoe(link_eoe[l]),
        .data(link_data[l]),
        .tim(tim),
        .learned(learned_q),
        .expected_id(expected_q),
        .push(rx_push[l]),
        .push_word(rx_word[l]),
        .push_parity(rx_push_parity[l]),
        .push_index(rx_push_index[l]),
        .drop(rx_drop[l]),
        .drop_parity(rx_drop_parity[l]),
        .flags(rx_flags[l]),
        .header_ok(header_ok[l]),
        .header_id(header_id[l])
    );

    assign push_entry = '{parity: rx_push_parity[l], index: rx_push_index[l], word: rx_word[l]};

    dpf_deskew_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk(clk),
        .rst(rst),
        .push(rx_push[l]),
        .push_data(push_entry),
        .pop(fifo_pop[l]),
        .head_valid(fifo_valid[l]),
        .head_data(fifo_head[l]),
        .count(fifo_count[l])
    );
  end

  // Drop and timing error accumulators, one set per slot parity
  logic [1:0][COUNT_W-1:0] drops_in;
  logic [1:0][COUNT_W-1:0] drops_q;
  logic [1:0] timing_err_q;

  always_comb begin
    drops_in = '0;
    for (int unsigned l = 0; l < LINKS; l++) begin
      drops_in[rx_drop_parity[l]] = drops_in[rx_drop_parity[l]] + COUNT_W'(rx_drop[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      drops_q <= '0;
      timing_err_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (tim.slot_start && parity == 1'(p)) begin
          drops_q[p] <= drops_in[p];
          timing_err_q[p] <= tim.marker_err;
        end else begin
          drops_q[p] <= drops_q[p] + drops_in[p];
          timing_err_q[p] <= timing_err_q[p] || (parity == 1'(p) && tim.marker_err);
        end
      end
    end
  end

  // Pairwise ID match at the window end
  logic vote_q;
  logic [LINKS-1:0][LINKS-1:0] match_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      vote_q <= 1'b0;
    end else begin
      vote_q <= window_end;
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      for (int unsigned l = 0; l < LINKS; l++) begin
        for (int unsigned m = 0; m < LINKS; m++) begin
          match_q[l][m] <= header_ok[l] && header_ok[m] && header_id[l] == header_id[m];
        end
      end
    end
  end

  // Majority of VOTE links, the lowest such link giving the ID
  logic major_found;
  logic [EVENT_ID_W-1:0] major_id;

  always_comb begin
    major_found = 1'b0;
    major_id = '0;
    for (int l = LINKS - 1; l >= 0; l--) begin
      logic [VOTES_W-1:0] votes;
      votes = '0;
      for (int unsigned m = 0; m < LINKS; m++) begin
        votes = votes + VOTES_W'(match_q[l][m]);
      end
      if (votes >= VOTES_W'(VOTE)) begin
        major_found = 1'b1;
        major_id = header_id[l];
      end
    end
  end

  logic decide_q;
  logic major_q;
  logic [EVENT_ID_W-1:0] major_id_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      decide_q <= 1'b0;
      major_q  <= 1'b0;
    end else begin
      decide_q <= vote_q;
      if (vote_q) begin
        major_q <= major_found;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vote_q) begin
      major_id_q <= major_id;
    end
  end

  // Learning and relearning
  // After the update in S + 18 the state describes the next slot, which is safe because this slot's window and tag
  // have already used it.
  logic prev_major_q;
  logic [EVENT_ID_W-1:0] prev_major_id_q;
  logic [2:0] run_q;
  logic [2:0] run_next;
  logic relearn;

  assign run_next = (run_q != '0 && major_id_q == prev_major_id_q + 1'b1) ? run_q + 1'b1 : 3'd1;
  assign relearn  = learned_q && major_q && major_id_q != expected_q && run_next == 3'd4;

  always_ff @(posedge clk) begin
    if (rst) begin
      learned_q <= 1'b0;
      expected_q <= '0;
      prev_major_q <= 1'b0;
      prev_major_id_q <= '0;
      run_q <= '0;
    end else if (decide_q) begin
      prev_major_q <= major_q;
      prev_major_id_q <= major_id_q;
      if (!learned_q) begin
        if (major_q && prev_major_q && major_id_q == prev_major_id_q + 1'b1) begin
          learned_q  <= 1'b1;
          expected_q <= major_id_q + 1'b1;
        end
        run_q <= '0;
      end else if (major_q && major_id_q != expected_q) begin
        expected_q <= relearn ? major_id_q + 1'b1 : expected_q + 1'b1;
        run_q <= relearn ? 3'd0 : run_next;
      end else begin
        expected_q <= expected_q + 1'b1;
        run_q <= '0;
      end
    end
  end

  assign id_learned = learned_q;

  // Aligned readout sequence
  logic active_q;
  logic [5:0] index_q;
  logic event_parity_q;
  logic [EVENT_ID_W-1:0] tag_id_q;
  logic [BX_W-1:0] tag_bx_q;
  logic tag_bank_q;
  logic [EPOCH_W-1:0] tag_epoch_q;
  logic tag_learned_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      active_q <= 1'b0;
      index_q <= '0;
      event_parity_q <= 1'b0;
    end else if (align_start) begin
      active_q <= 1'b1;
      index_q <= '0;
      event_parity_q <= parity;
    end else if (active_q) begin
      active_q <= (index_q != 6'(MAX_LINK_OBJ - 1));
      index_q  <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (align_start) begin
      tag_id_q <= learned_q ? expected_q : tim.slot_count;
      tag_bx_q <= tim.slot_bx;
      tag_bank_q <= tim.slot_bank;
      tag_epoch_q <= tim.slot_epoch;
      tag_learned_q <= learned_q;
    end
  end

  for (genvar l = 0; l < LINKS; l++) begin : gen_pop
    assign fifo_pop[l] = active_q && fifo_valid[l] && fifo_head[l].parity == event_parity_q &&
        fifo_head[l].index == index_q;
  end

  // Lane outputs
  logic [3*LINKS-1:0] link_flags;

  always_comb begin
    for (int unsigned l = 0; l < LINKS; l++) begin
      link_flags[3*l+:3] = rx_flags[l][event_parity_q];
      lanes.word[l] = fifo_head[l].word;
    end
  end

  assign lanes.first = active_q && index_q == '0;
  assign lanes.last = active_q && index_q == 6'(MAX_LINK_OBJ - 1);
  assign lanes.index = index_q;
  assign lanes.valid = fifo_pop;

  assign lanes.event_id = tag_id_q;
  assign lanes.bx = tag_bx_q;
  assign lanes.bank = tag_bank_q;
  assign lanes.epoch = tag_epoch_q;
  assign lanes.id_learned = tag_learned_q;
  assign lanes.link_flags = link_flags;
  assign lanes.timing_err = timing_err_q[event_parity_q];
  assign lanes.drops = drops_q[event_parity_q];

  // The vote of this slot settles in the cycle of lanes.first, so that cycle takes it straight from the vote.
  assign lanes.major_valid = vote_q ? major_found : major_q;
  assign lanes.major_id = vote_q ? major_id : major_id_q;

endmodule
