// Jet sorter and jet link payload.
// Kept jets enter an insertion list of N_JETS registers, highest pT first. They arrive in raster order, so a new jet
// goes behind every entry of equal pT. The finder's event end moves the whole list and the counts into a hold copy in
// one cycle, because the next event's first jets follow within a few cycles. The payload is then read from the hold
// copy: the sent jets, the HT word once it is ready, the ET word and the done pulse.
module dpf_calo_jet_sorter
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_JETS = 12
) (
    input logic clk,
    input logic rst,

    input logic jet_valid,
    input logic jet_kept,
    input logic [63:0] jet_word,
    input logic event_end,

    input logic ht_valid,
    input logic [63:0] ht_word,
    input logic [63:0] et_word,

    dpf_calo_jets_if.source jets
);

  localparam int unsigned INDEX_W = $clog2(N_JETS);

  typedef enum logic [2:0] {
    OUT_IDLE = 3'd0,
    OUT_JETS = 3'd1,
    OUT_HT   = 3'd2,
    OUT_ET   = 3'd3,
    OUT_DONE = 3'd4
  } out_state_e;

  // Insertion list
  logic [N_JETS-1:0] list_valid_q;
  logic [N_JETS-1:0][63:0] list_word_q;
  logic [N_JETS-1:0] behind;
  logic [N_JETS-1:0] place;
  logic insert;

  assign insert = jet_valid && jet_kept;

  always_comb begin
    for (int unsigned i = 0; i < N_JETS; i++) begin
      behind[i] = list_valid_q[i] && list_word_q[i][OBJ_PT_LSB+:PT_W] >= jet_word[OBJ_PT_LSB+:PT_W];
    end
    place[0] = !behind[0];
    for (int unsigned i = 1; i < N_JETS; i++) begin
      place[i] = !behind[i] && behind[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      list_valid_q <= '0;
    end else if (event_end) begin
      list_valid_q <= '0;
    end else if (insert) begin
      list_valid_q <= {list_valid_q[N_JETS-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      if (place[0]) begin
        list_word_q[0] <= jet_word;
      end
      for (int unsigned i = 1; i < N_JETS; i++) begin
        if (!behind[i]) begin
          list_word_q[i] <= place[i] ? jet_word : list_word_q[i-1];
        end
      end
    end
  end

  // Counts of the current event
  logic [JET_COUNT_W-1:0] found_q;
  logic [JET_COUNT_W-1:0] below_q;
  logic [JET_COUNT_W-1:0] sent_q;
  logic [JET_COUNT_W-1:0] truncated_q;

  always_ff @(posedge clk) begin
    if (rst || event_end) begin
      found_q <= '0;
      below_q <= '0;
      sent_q <= '0;
      truncated_q <= '0;
    end else if (jet_valid) begin
      found_q <= found_q + 1'b1;
      if (!jet_kept) begin
        below_q <= below_q + 1'b1;
      end else if (list_valid_q[N_JETS-1]) begin
        truncated_q <= truncated_q + 1'b1;
      end else begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  // Hold copy of the finished event
  logic [N_JETS-1:0][63:0] hold_word_q;
  logic [JET_COUNT_W-1:0] hold_found_q;
  logic [JET_COUNT_W-1:0] hold_below_q;
  logic [JET_COUNT_W-1:0] hold_sent_q;
  logic [JET_COUNT_W-1:0] hold_truncated_q;

  always_ff @(posedge clk) begin
    if (event_end) begin
      hold_word_q <= list_word_q;
      hold_found_q <= found_q;
      hold_below_q <= below_q;
      hold_sent_q <= sent_q;
      hold_truncated_q <= truncated_q;
    end
  end

  // Payload sequence
  // The first jet leaves straight from the list in the handover cycle, one cycle ahead of the hold copy.
  out_state_e state_q;
  out_state_e state_next;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index_next;
  logic ht_pending_q;
  logic ht_ready;
  logic emit;
  logic [63:0] emit_word;

  assign ht_ready = ht_valid || ht_pending_q;

  always_comb begin
    state_next = state_q;
    index_next = index_q;
    emit = 1'b0;
    emit_word = hold_word_q[index_q];
    unique case (state_q)
      OUT_IDLE: begin
        if (event_end && sent_q == '0) begin
          state_next = OUT_HT;
        end else if (event_end) begin
          state_next = (sent_q == JET_COUNT_W'(1)) ? OUT_HT : OUT_JETS;
          index_next = INDEX_W'(1);
          emit = 1'b1;
          emit_word = list_word_q[0];
        end
      end
      OUT_JETS: begin
        index_next = index_q + 1'b1;
        emit = 1'b1;
        if (JET_COUNT_W'(index_q) + 1'b1 == hold_sent_q) state_next = OUT_HT;
      end
      OUT_HT: begin
        if (ht_ready) begin
          state_next = OUT_ET;
          emit = 1'b1;
          emit_word = ht_word;
        end
      end
      OUT_ET: begin
        state_next = OUT_DONE;
        emit = 1'b1;
        emit_word = et_word;
      end
      OUT_DONE: state_next = OUT_IDLE;
      default:  state_next = OUT_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q <= OUT_IDLE;
      index_q <= '0;
      ht_pending_q <= 1'b0;
      jets.valid <= 1'b0;
      jets.done <= 1'b0;
    end else begin
      state_q <= state_next;
      index_q <= index_next;
      if (state_q == OUT_HT && ht_ready) begin
        ht_pending_q <= 1'b0;
      end else if (ht_valid) begin
        ht_pending_q <= 1'b1;
      end
      jets.valid <= emit;
      jets.done  <= state_q == OUT_DONE;
    end
  end

  always_ff @(posedge clk) begin
    jets.word <= emit_word;
    jets.found <= hold_found_q;
    jets.below <= hold_below_q;
    jets.sent <= hold_sent_q;
    jets.truncated <= hold_truncated_q;
  end

endmodule
