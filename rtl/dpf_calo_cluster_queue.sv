// Cluster words of one finder, one a cycle, and the event's done after its last word.
// A pass pushes its valid lanes in lane order and then the event end. Seeds of one kind in three consecutive rows are
// at least 3 columns apart, so a pass brings at most 2 words and three rows at most 3 in six cycles. With one entry
// leaving every cycle the queue holds at most 2, the done included, and we give it 4.
module dpf_calo_cluster_queue
  import dpf_calo_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst,

    input logic [LANES-1:0] push_valid,
    input logic [LANES-1:0][63:0] push_word,
    input logic push_done,
    input logic [CLUSTER_COUNT_W-1:0] push_failed,

    dpf_calo_cluster_if.source out,
    output logic [$clog2(DEPTH+1)-1:0] occupancy
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned PUSH_W = $clog2(LANES + 2);

  if (DEPTH != 2 ** PTR_W) begin : gen_depth_check
    $error("dpf_calo_cluster_queue: DEPTH must be a power of two");
  end

  typedef struct packed {
    logic done;
    logic [CLUSTER_COUNT_W-1:0] failed;
    logic [63:0] word;
  } entry_t;

  entry_t [DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [FILL_W-1:0] fill_q;

  // Lane ranks
  logic [LANES-1:0][PUSH_W-1:0] rank;
  logic [PUSH_W-1:0] words;
  logic [PUSH_W-1:0] pushes;
  logic pop;

  always_comb begin
    words = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      rank[l] = words;
      words   = words + PUSH_W'(push_valid[l]);
    end
    pushes = words + PUSH_W'(push_done);
  end

  assign pop = fill_q != '0;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (push_valid[l]) begin
        entry_q[write_ptr_q+PTR_W'(rank[l])] <= '{done: 1'b0, failed: '0, word: push_word[l]};
      end
    end
    if (push_done) begin
      entry_q[write_ptr_q+PTR_W'(words)] <= '{done: 1'b1, failed: push_failed, word: '0};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      fill_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(pushes);
      read_ptr_q <= read_ptr_q + PTR_W'(pop);
      fill_q <= fill_q + FILL_W'(pushes) - FILL_W'(pop);
    end
  end

  assign occupancy = fill_q;

  // Registered outputs and the word count of the event
  entry_t head;
  logic valid_q;
  logic [63:0] word_q;
  logic done_q;
  logic [CLUSTER_COUNT_W-1:0] count_q;
  logic [CLUSTER_COUNT_W-1:0] failed_q;
  logic [CLUSTER_COUNT_W-1:0] words_q;

  assign head = entry_q[read_ptr_q];

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= 1'b0;
      done_q  <= 1'b0;
      words_q <= '0;
    end else begin
      valid_q <= pop && !head.done;
      done_q  <= pop && head.done;
      if (pop && head.done) begin
        words_q <= '0;
      end else if (pop) begin
        words_q <= words_q + 1'b1;
      end
    end
    if (pop) begin
      word_q   <= head.word;
      count_q  <= words_q;
      failed_q <= head.failed;
    end
  end

  assign out.valid  = valid_q;
  assign out.word   = word_q;
  assign out.done   = done_q;
  assign out.count  = count_q;
  assign out.failed = failed_q;

endmodule
