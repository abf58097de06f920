// Calorimeter trigger top-level testbench
module calo_tb_top
  import dpf_tb_pkg::file_fatal;
  import dpf_tb_pkg::finish_run;
  import dpf_tb_pkg::watchdog;
  import calo_tb_pkg::*;
#(
    parameter int unsigned N_ETA = 32,
    parameter int unsigned N_CORE = 8,
    parameter int unsigned N_JETS = 12,
    parameter int unsigned OUT_DELAY = 199,
    parameter int unsigned ORBIT_BX = 72
);

  logic clk;
  int cycle;

  logic rst_core;
  logic rst_apb;
  logic bx_marker;
  logic orbit_marker;
  logic [N_LINKS-1:0] link_valid;
  logic [N_LINKS-1:0] link_eoe;
  logic [N_LINKS-1:0][63:0] link_data;
  logic [N_OUT-1:0] out_valid;
  logic [N_OUT-1:0] out_eoe;
  logic [N_OUT-1:0][63:0] out_data;
  logic status_valid;
  logic [STATUS_W-1:0] status;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  string stim_path;
  string exp_path;
  int end_cycle = -1;
  int errors = 0;

  dpf_tb_clock u_clock (
      .clk(clk),
      .cycle(cycle)
  );

  // Design
  dpf_calo_top #(
      .N_ETA(N_ETA),
      .N_CORE(N_CORE),
      .N_JETS(N_JETS),
      .OUT_DELAY(OUT_DELAY),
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
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(status),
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
      .N_LINKS(N_LINKS),
      .ADDR_W(ADDR_W),
      .ORBIT_BX(ORBIT_BX),
      .APB_LINE_OFFSET(0)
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
  calo_monitor #(
      .N_ETA(N_ETA),
      .N_CORE(N_CORE),
      .N_JETS(N_JETS)
  ) u_monitor (
      .clk(clk),
      .cycle(cycle),
      .rst_core(rst_core),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(status),
      .irq(irq)
  );

  calo_scoreboard #(
      .OUT_DELAY(OUT_DELAY)
  ) u_scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_core(rst_core),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(status),
      .irq(irq)
  );

  function automatic int total_errors();
    return errors + u_player.u_apb.errors + u_monitor.total_errors() + u_scoreboard.total_errors();
  endfunction

  function automatic int total_passed();
    return u_scoreboard.passed + u_player.u_apb.passed;
  endfunction

  function automatic int field_bits();
    int sum = 0;
    for (int i = 0; i < STATUS_FIELDS; i++) sum += FIELD_WIDTH[i];
    return sum;
  endfunction

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) file_fatal("+stim", 0, "plusarg missing");
    if (!$value$plusargs("exp=%s", exp_path)) file_fatal("+exp", 0, "plusarg missing");
    if ($bits(u_dut.status) != STATUS_W || field_bits() != STATUS_W) file_fatal("dpf_calo_top", 0, "status width");
    u_player.load(stim_path);
    u_player.require("N_ETA", longint'(N_ETA));
    u_player.require("N_CORE", longint'(N_CORE));
    u_player.require("N_JETS", longint'(N_JETS));
    u_player.require("OUT_DELAY", longint'(OUT_DELAY));
    end_cycle = u_player.end_cycle;
    u_scoreboard.load(exp_path, end_cycle);
    $display("testbench: %s, %0d expected events, %0d APB accesses, %0d cycles", stim_path,
             u_scoreboard.expected_events, u_player.u_apb.accesses.size(), end_cycle + 1);

    u_player.run();

    u_scoreboard.final_check();
    if (u_monitor.u_frames.cut > 0) $display("monitor: %0d frames cut by core reset", u_monitor.u_frames.cut);
    if (u_scoreboard.statuses.num() == 0 && u_player.u_apb.checks == 0) begin
      errors++;
      $display("ERROR: the test checked no event and no APB access");
    end
    finish_run(total_passed(), total_errors());
  end

  always @(posedge clk) watchdog(cycle, end_cycle, total_passed(), total_errors());

endmodule
