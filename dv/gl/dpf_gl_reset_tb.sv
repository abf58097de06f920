// Control outputs of the dpf_top netlist after a reset from an all-X start
`timescale 1ns / 1ps
module dpf_gl_reset_tb;

  localparam int RESET_CYCLES = 8;

  // Longer than the latency from the last input word to the last output word, so an unknown valid
  // bit anywhere in the pipeline would reach out_valid
  localparam int CHECK_CYCLES = 400;

  reg clk = 1'b0;
  reg rst_core;
  reg rst_apb;
  reg bx_marker;
  reg orbit_marker;
  reg [4:0] link_valid;
  reg [4:0] link_eoe;
  reg [319:0] link_data;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;

  wire out_valid;
  wire out_first;
  wire out_last;
  wire [63:0] out_data;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  integer cycle;
  integer errors = 0;

  always #5 clk = ~clk;

  dpf_top u_dut (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  task automatic check(input string name, input logic value);
    if (value !== 1'b0 && value !== 1'b1) begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR cycle %0d after reset: %s is %b", cycle, name, value);
    end
  endtask

  // Idle inputs, both resets held from time 0
  initial begin
    rst_core = 1'b1;
    rst_apb = 1'b1;
    bx_marker = 1'b0;
    orbit_marker = 1'b0;
    link_valid = '0;
    link_eoe = '0;
    link_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_core = 1'b0;
    rst_apb  = 1'b0;

    // Sample between edges
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check("out_valid", out_valid);
      check("out_first", out_first);
      check("out_last", out_last);
      check("pready", pready);
      check("pslverr", pslverr);
      check("irq", irq);
    end

    if (errors != 0) $fatal(1, "%0d unknown control outputs after reset", errors);
    $display("control outputs known for %0d cycles after a reset of %0d cycles", CHECK_CYCLES, RESET_CYCLES);
    $finish;
  end

endmodule
