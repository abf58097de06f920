// Testbench clock and cycle count
module dpf_tb_clock (
    output logic clk,
    output int cycle
);

  initial begin
    cycle = 0;
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
