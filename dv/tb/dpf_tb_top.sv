// Dahlia-PF top-level testbench
module dpf_tb_top
  import dpf_tb_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned ORBIT_BX = 72
);

  logic clk;
  int cycle;

  logic rst_core;
  logic rst_apb;
  logic bx_marker;
  logic orbit_marker;
  logic [4:0] link_valid;
  logic [4:0] link_eoe;
  logic [4:0][63:0] link_data;
  logic out_valid;
  logic out_first;
  logic out_last;
  logic [63:0] out_data;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int frame_count;
  logic [65:0][63:0] frame_words;
  int frame_first_cycle;
  int frame_last_cycle;

  string stim_path;
  string exp_path;
  int end_cycle = -1;
  int errors = 0;

  dpf_tb_clock u_clock (
      .clk(clk),
      .cycle(cycle)
  );

  // Design
  dpf_top #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .ORBIT_BX(ORBIT_BX)
  ) u_dut (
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

  // Stimulus
  dpf_player #(
      .N_LINKS(5),
      .ADDR_W(12),
      .ORBIT_BX(ORBIT_BX),
      .APB_LINE_OFFSET(1)
  ) u_player (
      .clk(clk),
      .cycle(cycle),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // Checking
  dpf_out_monitor u_monitor (
      .clk(clk),
      .cycle(cycle),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
      .irq(irq),
      .pready(pready),
      .frame_count(frame_count),
      .frame_words(frame_words),
      .frame_first_cycle(frame_first_cycle),
      .frame_last_cycle(frame_last_cycle)
  );

  dpf_scoreboard u_scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_core(rst_core),
      .frame_count(frame_count),
      .frame_words(frame_words),
      .frame_first_cycle(frame_first_cycle),
      .frame_last_cycle(frame_last_cycle),
      .irq(irq)
  );

  function automatic int total_errors();
    return errors + u_player.u_apb.errors + u_monitor.errors + u_scoreboard.errors;
  endfunction

  // Player: inputs of cycle c change one time unit after the rising edge that starts it
  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) file_fatal("+stim", 0, "plusarg missing");
    if (!$value$plusargs("exp=%s", exp_path)) file_fatal("+exp", 0, "plusarg missing");
    u_player.load(stim_path);
    u_player.require("N_REGIONS", longint'(N_REGIONS));
    u_player.require("N_TRK", longint'(N_TRK));
    u_player.require("OUT_OFFSET", longint'(out_offset(N_REGIONS)));
    end_cycle = u_player.end_cycle;
    u_scoreboard.load(exp_path, out_offset(N_REGIONS), end_cycle);
    $display("testbench: %s, %0d expected events, %0d cycles", stim_path, u_scoreboard.expected_events,
             end_cycle + 1);

    u_player.run();

    // One more edge lets the scoreboard take the frame that ends in END
    @(posedge clk);
    #1;

    u_scoreboard.final_check();
    if (u_monitor.discarded > 0) $display("monitor: %0d frames cut by core reset", u_monitor.discarded);
    if (u_scoreboard.unchecked > 0) $display("scoreboard: %0d optional frames checked for framing only",
                                             u_scoreboard.unchecked);
    if (u_scoreboard.passed == 0 && u_player.u_apb.checks == 0) begin
      errors++;
      $display("ERROR: the test checked no frame and no APB access");
    end
    finish_run(u_scoreboard.passed, total_errors());
  end

  always @(posedge clk) watchdog(cycle, end_cycle, u_scoreboard.passed, total_errors());

endmodule
