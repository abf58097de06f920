// Pipelined adder tree, two stages per level: both halves of the add in the first, the low carry in the second
module dpf_puppi_sum #(
    parameter int unsigned N = 24,
    parameter int unsigned ACC_W = 54
) (
    input logic clk,
    input logic [ACC_W-1:0] term[N],
    output logic [ACC_W-1:0] sum
);

  localparam int unsigned LEVELS = $clog2(N);
  localparam int unsigned WIDTH = 1 << LEVELS;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  logic [ACC_W-1:0] node[LEVELS+1][WIDTH];

  // Leaves, padded with zeros
  for (genvar i = 0; i < WIDTH; i++) begin : gen_leaf
    if (i < N) begin : gen_term
      assign node[0][i] = term[i];
    end else begin : gen_zero
      assign node[0][i] = '0;
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : gen_level
    localparam int unsigned OUTPUTS = WIDTH >> (level + 1);

    for (genvar i = 0; i < WIDTH; i++) begin : gen_node
      if (i < OUTPUTS) begin : gen_add
        logic [LOW_W:0] low_q;
        logic [HIGH_W-1:0] high_q;
        logic [HIGH_W-1:0] high;

        // Both halves, the low carry kept apart
        // The high halves are added here rather than registered as they are, so no input reaches a flop without
        // logic, and a register fewer per node keeps the clock tree short enough for hold at the input budget.
        always_ff @(posedge clk) begin
          low_q  <= {1'b0, node[level][2*i][LOW_W-1:0]} + {1'b0, node[level][2*i+1][LOW_W-1:0]};
          high_q <= node[level][2*i][ACC_W-1:LOW_W] + node[level][2*i+1][ACC_W-1:LOW_W];
        end

        // Low carry into the high half
        assign high = high_q + HIGH_W'(low_q[LOW_W]);

        always_ff @(posedge clk) begin
          node[level+1][i] <= {high, low_q[LOW_W-1:0]};
        end
      end else begin : gen_unused
        assign node[level+1][i] = '0;
      end
    end
  end

  assign sum = node[LEVELS][0];

endmodule
