// Formal wrapper of dpf_deskew_fifo
module dpf_deskew_fifo_formal #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 5
) (
    input logic clk,
    input logic rst,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    input logic track
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic head_valid;
  logic [WIDTH-1:0] head_data;
  logic [COUNT_W-1:0] count;
  logic started;

  dpf_deskew_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst(rst),
      .push(push),
      .push_data(push_data),
      .pop(pop),
      .head_valid(head_valid),
      .head_data(head_data),
      .count(count)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Environment
  // The event builder never pushes into a full FIFO or pops an empty one, which its checker asserts in simulation.
  always_comb begin
    if (!started) assume (rst);
    if (!rst) begin
      assume (!(pop && !head_valid));
      assume (!(push && !pop && count == COUNT_W'(DEPTH)));
    end
  end

  // Shadow count
  logic [COUNT_W-1:0] shadow_count;
  always_ff @(posedge clk) begin
    if (rst) shadow_count <= '0;
    else shadow_count <= shadow_count + COUNT_W'(push) - COUNT_W'(pop);
  end

  // Tracked entry
  // One pushed word is picked at random, and we count the entries ahead of it. It must be at the head when that
  // count reaches zero and must leave on the next pop, which shows no entry is lost, duplicated or reordered.
  logic tracking;
  logic [WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking <= 1'b0;
      ahead <= '0;
    end else if (!tracking) begin
      if (push && track) begin
        tracking <= 1'b1;
        tracked_data <= push_data;
        ahead <= count - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead == '0) tracking <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      assert (count <= COUNT_W'(DEPTH));
      assert (count == shadow_count);
      assert (head_valid == (count != '0));
      if (tracking) assert (ahead < count);
      if (tracking && ahead == '0) assert (head_data == tracked_data);
    end
  end

endmodule
