// Prints the flops of the probe library before its first clock edge
module dpf_gl_probe_tb;
  logic clk = 1'b0;
  logic [15:0] q;

  dpf_gl_probe u_probe (
      .clk(clk),
      .d  (16'h0000),
      .q  (q)
  );

  initial begin
    #1;
    $display("probe flops %h", q);
    $finish;
  end
endmodule
