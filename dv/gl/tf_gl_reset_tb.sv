// Control outputs of the dpf_tf_top netlist after a reset from an all-X start
`timescale 1ns / 1ps
module tf_gl_reset_tb;

  localparam int RESET_CYCLES = 8;
  localparam int BX_CYCLES = 11;

  // Each phase is longer than the header cycle S + 199 plus a full frame, so an unknown valid bit anywhere in the
  // pipeline would reach out_valid
  localparam int IDLE_CYCLES = 400;
  localparam int RUN_CYCLES = 400;

  reg clk = 1'b0;
  reg rst_core;
  reg rst_apb;
  reg bx_marker;
  reg orbit_marker;
  reg [5:0] link_valid;
  reg [5:0] link_eoe;
  reg [383:0] link_data;
  reg psel;
  reg penable;
  reg pwrite;
  reg [12:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;

  wire [1:0] out_valid;
  wire [1:0] out_eoe;
  wire [127:0] out_data;
  wire status_valid;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  integer cycle;
  integer errors = 0;
  integer statuses = 0;
  integer words = 0;
  string phase;

  always #5 clk = ~clk;

  dpf_tf_top u_dut (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(),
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
      if (errors <= 20) $display("ERROR %s cycle %0d: %s is %b", phase, cycle, name, value);
    end
  endtask

  task automatic check_all();
    check("out_valid[0]", out_valid[0]);
    check("out_valid[1]", out_valid[1]);
    check("out_eoe[0]", out_eoe[0]);
    check("out_eoe[1]", out_eoe[1]);
    check("status_valid", status_valid);
    check("pready", pready);
    check("pslverr", pslverr);
    check("irq", irq);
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
    rst_apb = 1'b0;

    // Sample between edges
    phase = "idle";
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_all();
    end

    // Markers start, so the timing unit locks and empty events run through every unit
    phase = "running";
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      bx_marker = (cycle % BX_CYCLES) == 0;
      orbit_marker = cycle == 0;
      @(negedge clk);
      check_all();
      statuses = statuses + (status_valid === 1'b1);
      words = words + (out_valid[0] === 1'b1) + (out_valid[1] === 1'b1);
    end

    if (errors != 0) $fatal(1, "%0d unknown control outputs after reset", errors);
    $display("control outputs known for %0d idle and %0d running cycles after a reset of %0d cycles", IDLE_CYCLES,
             RUN_CYCLES, RESET_CYCLES);
    $display("running: %0d event statuses and %0d output words", statuses, words);
    $finish;
  end

endmodule
