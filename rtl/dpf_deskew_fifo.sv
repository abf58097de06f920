// Small flop FIFO holding accepted link objects until their aligned cycle
module dpf_deskew_fifo #(
    parameter int unsigned WIDTH = 71,
    parameter int unsigned DEPTH = 17
) (
    input logic clk,
    input logic rst,

    input logic push,
    input logic [WIDTH-1:0] push_data,

    input logic pop,
    output logic head_valid,
    output logic [WIDTH-1:0] head_data,

    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_ENTRY = PTR_W'(DEPTH - 1);

  logic [DEPTH-1:0][WIDTH-1:0] mem;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= push_data;
    end
  end

  // Pointers
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_ENTRY) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_ENTRY) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign head_valid = (count_q != '0);
  assign head_data = mem[read_ptr_q];
  assign count = count_q;

endmodule
