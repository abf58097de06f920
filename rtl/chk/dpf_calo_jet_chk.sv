// Jet finder, sorter and jet payload checks
module dpf_calo_jet_chk
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_CORE = 8,
    parameter int unsigned N_JETS = 12,
    localparam int unsigned TAG_W = 3 + ROW_SLOT_W,
    localparam int unsigned CORE_ROWS = 2 * JET_RADIUS + 1,
    localparam int unsigned ROW_SUM_W = TOTAL_W + 4,
    localparam int unsigned STRIP_ROW_W = TOTAL_W + 2
) (
    input logic clk,
    input logic rst,

    input logic window_shift,
    input dpf_calo_row_t [WINDOW_ROWS-1:0] window_rows,

    input logic kept_new,
    input logic [WINDOW_ROWS:0][TAG_W-1:0] kept_tags,
    input logic [N_CORE-1:0] seeds,

    input logic lane_start,
    input logic [WINDOW_ROWS-1:0][TAG_W-1:0] lane_tags,
    input logic [WINDOW_ROWS-1:0][ROW_SUM_W-1:0] lane_sums,
    input logic [CORE_ROWS-1:0][STRIP_ROW_W-1:0] lane_left,
    input logic [CORE_ROWS-1:0][STRIP_ROW_W-1:0] lane_right,
    input logic [CORE_ROWS-1:0] lane_sat,

    input logic jet_valid,
    input logic event_end,
    input logic [N_JETS-1:0] list_valid,
    input logic [N_JETS-1:0][63:0] list_word,
    input logic [JET_COUNT_W-1:0] hold_sent,

    input logic jets_valid,
    input logic [PT_W-1:0] jets_pt,
    input logic jets_done,
    input logic [JET_COUNT_W-1:0] found,
    input logic [JET_COUNT_W-1:0] below,
    input logic [JET_COUNT_W-1:0] sent,
    input logic [JET_COUNT_W-1:0] truncated
);

  // Kept rows are written from the window's newest row five cycles after its shift
  localparam int unsigned ENTRY_LAT = 5;
  localparam int unsigned FIRST_CORE_ROW = JET_LAG - JET_RADIUS;
  localparam int unsigned MIN_SPACING = JET_RADIUS + 1;
  localparam int unsigned HISTORY = JET_RADIUS;
  localparam int unsigned DONE_WITHIN = N_JETS + 8;
  localparam int unsigned AGE_W = $clog2(DONE_WITHIN + 2);
  localparam int unsigned WORDS_W = JET_COUNT_W + 1;

  localparam int unsigned LIVE_BIT = TAG_W - 1;
  localparam int unsigned PARITY_BIT = TAG_W - 2;
  localparam int unsigned BANK_BIT = TAG_W - 3;

  // Tags of the window rows
  logic [WINDOW_ROWS-1:0][TAG_W-1:0] window_tags;

  always_comb begin
    for (int unsigned r = 0; r < WINDOW_ROWS; r++) begin
      window_tags[r] = {window_rows[r].live, window_rows[r].parity, window_rows[r].bank, window_rows[r].slot};
    end
  end

  a_shift_spacing :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && window_shift |-> !$past(window_shift));

  a_kept_rows :
  assert property (@(posedge clk) disable iff (rst) kept_new |-> kept_tags[WINDOW_ROWS-1:0] == $past(
      window_tags, ENTRY_LAT
  ));

  // Rows of one event share its parity and bank
  logic event_open_q;
  logic event_parity_q;
  logic event_bank_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      event_open_q <= 1'b0;
    end else if (window_shift && window_rows[0].slot == '0) begin
      event_open_q <= 1'b1;
    end
    if (window_shift && window_rows[0].slot == '0) begin
      event_parity_q <= window_rows[0].parity;
      event_bank_q   <= window_rows[0].bank;
    end
  end

  a_event_rows :
  assert property (@(posedge clk) disable iff (rst) window_shift && window_rows[0].slot != '0 && event_open_q |->
                   window_rows[0].parity == event_parity_q && window_rows[0].bank == event_bank_q);

  // No lane result takes a row of another event
  logic [WINDOW_ROWS-1:0] same_event;
  logic foreign_term;
  logic bank_mismatch;

  always_comb begin
    foreign_term  = 1'b0;
    bank_mismatch = 1'b0;
    for (int unsigned r = 0; r < WINDOW_ROWS; r++) begin
      same_event[r] = lane_tags[r][LIVE_BIT] && lane_tags[r][PARITY_BIT] == lane_tags[JET_LAG][PARITY_BIT];
      if (!same_event[r] && lane_sums[r] != '0) foreign_term = 1'b1;
      if (same_event[r] && lane_tags[r][BANK_BIT] != lane_tags[JET_LAG][BANK_BIT]) bank_mismatch = 1'b1;
    end
    for (int unsigned d = 0; d < CORE_ROWS; d++) begin
      if (!same_event[FIRST_CORE_ROW+d] && (lane_left[d] != '0 || lane_right[d] != '0 || lane_sat[d])) begin
        foreign_term = 1'b1;
      end
    end
  end

  a_lane_one_event :
  assert property (@(posedge clk) disable iff (rst) lane_start |-> lane_tags[JET_LAG][LIVE_BIT] && !foreign_term);

  a_lane_bank :
  assert property (@(posedge clk) disable iff (rst) lane_start |-> !bank_mismatch);

  // Seed spacing against the same row and the previous four rows of the event
  logic [HISTORY-1:0] history_live_q;
  logic [HISTORY-1:0] history_parity_q;
  logic [HISTORY-1:0][N_CORE-1:0] history_seeds_q;
  logic centre_live;
  logic centre_parity;
  logic seeds_too_close;

  assign centre_live   = kept_tags[JET_LAG][LIVE_BIT];
  assign centre_parity = kept_tags[JET_LAG][PARITY_BIT];

  always_ff @(posedge clk) begin
    if (rst) begin
      history_live_q <= '0;
    end else if (kept_new) begin
      history_live_q <= {history_live_q[HISTORY-2:0], centre_live};
    end
    if (kept_new) begin
      history_parity_q <= {history_parity_q[HISTORY-2:0], centre_parity};
      history_seeds_q  <= {history_seeds_q[HISTORY-2:0], seeds};
    end
  end

  always_comb begin
    seeds_too_close = 1'b0;
    for (int a = 0; a < int'(N_CORE); a++) begin
      for (int b = 0; b < int'(N_CORE); b++) begin
        if (b > a && b - a < int'(MIN_SPACING) && seeds[a] && seeds[b]) seeds_too_close = 1'b1;
        for (int unsigned d = 0; d < HISTORY; d++) begin
          if (history_live_q[d] && history_parity_q[d] == centre_parity && seeds[a] && history_seeds_q[d][b] &&
              (a > b ? a - b : b - a) < int'(MIN_SPACING)) begin
            seeds_too_close = 1'b1;
          end
        end
      end
    end
  end

  a_seed_spacing :
  assert property (@(posedge clk) disable iff (rst) kept_new |-> !seeds_too_close && (centre_live || seeds == '0));

  // Sorter list in descending pT
  logic list_unsorted;

  always_comb begin
    list_unsorted = 1'b0;
    for (int unsigned i = 1; i < N_JETS; i++) begin
      if (list_valid[i] &&
          (!list_valid[i-1] || list_word[i-1][OBJ_PT_LSB+:PT_W] < list_word[i][OBJ_PT_LSB+:PT_W])) begin
        list_unsorted = 1'b1;
      end
    end
  end

  a_list_sorted :
  assert property (@(posedge clk) disable iff (rst) !list_unsorted);

  a_end_alone :
  assert property (@(posedge clk) disable iff (rst) event_end |-> !jet_valid);

  // Payload of each event
  logic pending_q;
  logic [AGE_W-1:0] age_q;
  logic [WORDS_W-1:0] words_q;
  logic [PT_W-1:0] previous_pt_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_q <= 1'b0;
      age_q <= '0;
      words_q <= '0;
    end else begin
      if (event_end) begin
        pending_q <= 1'b1;
        age_q <= '0;
      end else if (jets_done) begin
        pending_q <= 1'b0;
      end else if (pending_q && age_q <= AGE_W'(DONE_WITHIN)) begin
        age_q <= age_q + 1'b1;
      end
      if (jets_done) begin
        words_q <= '0;
      end else if (jets_valid) begin
        words_q <= words_q + 1'b1;
      end
    end
    if (jets_valid) begin
      previous_pt_q <= jets_pt;
    end
  end

  a_one_end :
  assert property (@(posedge clk) disable iff (rst) event_end |-> !pending_q);

  a_one_done :
  assert property (@(posedge clk) disable iff (rst) jets_done |-> pending_q);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (rst) pending_q |-> age_q < AGE_W'(DONE_WITHIN));

  a_words_in_event :
  assert property (@(posedge clk) disable iff (rst) jets_valid |-> pending_q && !jets_done);

  a_payload_sorted :
  assert property (@(posedge clk) disable iff (rst) jets_valid && words_q != '0 && words_q < WORDS_W'(hold_sent) |->
                   jets_pt <= previous_pt_q);

  a_word_count :
  assert property (@(posedge clk) disable iff (rst) jets_done |-> words_q == WORDS_W'(sent) + WORDS_W'(2));

  a_balance :
  assert property (@(posedge clk) disable iff (rst) jets_done |->
                   WORDS_W'(found) == WORDS_W'(below) + WORDS_W'(sent) + WORDS_W'(truncated));

endmodule

bind dpf_calo_jets dpf_calo_jet_chk #(
    .N_CORE(N_CORE),
    .N_JETS(N_JETS)
) u_dpf_calo_jet_chk (
    .clk(clk),
    .rst(rst),
    .window_shift(window.shift),
    .window_rows(window.rows),
    .kept_new(u_finder.kept_new_q),
    .kept_tags(u_finder.kept_tag_q),
    .seeds(u_finder.seed),
    .lane_start(u_finder.lane_start),
    .lane_tags(u_finder.window_tag),
    .lane_sums(u_finder.sum_term),
    .lane_left(u_finder.left_term),
    .lane_right(u_finder.right_term),
    .lane_sat(u_finder.sat_term),
    .jet_valid(jet_valid),
    .event_end(event_end),
    .list_valid(u_sorter.list_valid_q),
    .list_word(u_sorter.list_word_q),
    .hold_sent(u_sorter.hold_sent_q),
    .jets_valid(jets.valid),
    .jets_pt(jets.word[dpf_base_pkg::OBJ_PT_LSB+:dpf_base_pkg::PT_W]),
    .jets_done(jets.done),
    .found(jets.found),
    .below(jets.below),
    .sent(jets.sent),
    .truncated(jets.truncated)
);
