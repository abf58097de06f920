// Chain testbench: track finder output links into Dahlia-PF's track links
module chain_tb_top
  import dpf_tb_pkg::file_fatal;
  import dpf_tb_pkg::finish_run;
  import dpf_tb_pkg::watchdog;
  import dpf_tb_pkg::out_offset;
  import tf_tb_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned N_STUBS = 64,
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned ORBIT_BX = 72
);

  localparam int DPF_LINKS = 5;
  localparam int DPF_ADDR_W = 12;

  logic clk;
  int cycle;

  // Track finder
  logic tf_rst_core;
  logic tf_rst_apb;
  logic tf_bx_marker;
  logic tf_orbit_marker;
  logic [N_LINKS-1:0] stub_valid;
  logic [N_LINKS-1:0] stub_eoe;
  logic [N_LINKS-1:0][63:0] stub_data;
  logic [N_OUT-1:0] out_valid;
  logic [N_OUT-1:0] out_eoe;
  logic [N_OUT-1:0][63:0] out_data;
  logic status_valid;
  logic [STATUS_W-1:0] status;
  logic tf_psel;
  logic tf_penable;
  logic tf_pwrite;
  logic [ADDR_W-1:0] tf_paddr;
  logic [31:0] tf_pwdata;
  logic [3:0] tf_pstrb;
  logic [2:0] tf_pprot;
  logic [31:0] tf_prdata;
  logic tf_pready;
  logic tf_pslverr;
  logic tf_irq;

  // Dahlia-PF
  logic dpf_rst_core;
  logic dpf_rst_apb;
  logic dpf_bx_marker;
  logic dpf_orbit_marker;
  logic [DPF_LINKS-1:0] played_valid;
  logic [DPF_LINKS-1:0] played_eoe;
  logic [DPF_LINKS-1:0][63:0] played_data;
  logic [DPF_LINKS-1:0] dpf_link_valid;
  logic [DPF_LINKS-1:0] dpf_link_eoe;
  logic [DPF_LINKS-1:0][63:0] dpf_link_data;
  logic dpf_out_valid;
  logic dpf_out_first;
  logic dpf_out_last;
  logic [63:0] dpf_out_data;
  logic dpf_psel;
  logic dpf_penable;
  logic dpf_pwrite;
  logic [DPF_ADDR_W-1:0] dpf_paddr;
  logic [31:0] dpf_pwdata;
  logic [3:0] dpf_pstrb;
  logic [2:0] dpf_pprot;
  logic [31:0] dpf_prdata;
  logic dpf_pready;
  logic dpf_pslverr;
  logic dpf_irq;

  int frame_count;
  logic [65:0][63:0] frame_words;
  int frame_first_cycle;
  int frame_last_cycle;

  string path[4];
  int end_cycle = -1;
  int errors = 0;
  int chain_frames = 0;
  int chain_tracks = 0;
  int tracks_of_slot[int];
  int handled = 0;

  dpf_tb_clock u_clock (
      .clk(clk),
      .cycle(cycle)
  );

  // Designs, the track links straight from the track finder
  dpf_tf_top #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI),
      .N_STUBS(N_STUBS),
      .ORBIT_BX(ORBIT_BX)
  ) u_tf (
      .clk(clk),
      .rst_core(tf_rst_core),
      .rst_apb(tf_rst_apb),
      .bx_marker(tf_bx_marker),
      .orbit_marker(tf_orbit_marker),
      .link_valid(stub_valid),
      .link_eoe(stub_eoe),
      .link_data(stub_data),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(status),
      .psel(tf_psel),
      .penable(tf_penable),
      .pwrite(tf_pwrite),
      .paddr(tf_paddr),
      .pwdata(tf_pwdata),
      .pstrb(tf_pstrb),
      .pprot(tf_pprot),
      .prdata(tf_prdata),
      .pready(tf_pready),
      .pslverr(tf_pslverr),
      .irq(tf_irq)
  );

  assign dpf_link_valid = {played_valid[DPF_LINKS-1:N_OUT], out_valid};
  assign dpf_link_eoe = {played_eoe[DPF_LINKS-1:N_OUT], out_eoe};
  assign dpf_link_data = {played_data[DPF_LINKS-1:N_OUT], out_data};

  dpf_top #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .ORBIT_BX(ORBIT_BX)
  ) u_dpf (
      .clk(clk),
      .rst_core(dpf_rst_core),
      .rst_apb(dpf_rst_apb),
      .bx_marker(dpf_bx_marker),
      .orbit_marker(dpf_orbit_marker),
      .link_valid(dpf_link_valid),
      .link_eoe(dpf_link_eoe),
      .link_data(dpf_link_data),
      .out_valid(dpf_out_valid),
      .out_first(dpf_out_first),
      .out_last(dpf_out_last),
      .out_data(dpf_out_data),
      .psel(dpf_psel),
      .penable(dpf_penable),
      .pwrite(dpf_pwrite),
      .paddr(dpf_paddr),
      .pwdata(dpf_pwdata),
      .pstrb(dpf_pstrb),
      .pprot(dpf_pprot),
      .prdata(dpf_prdata),
      .pready(dpf_pready),
      .pslverr(dpf_pslverr),
      .irq(dpf_irq)
  );

  // Stimulus
  dpf_player #(
      .N_LINKS(N_LINKS),
      .ADDR_W(ADDR_W),
      .ORBIT_BX(ORBIT_BX),
      .APB_LINE_OFFSET(0)
  ) u_tf_player (
      .clk(clk),
      .cycle(cycle),
      .rst_core(tf_rst_core),
      .rst_apb(tf_rst_apb),
      .bx_marker(tf_bx_marker),
      .orbit_marker(tf_orbit_marker),
      .link_valid(stub_valid),
      .link_eoe(stub_eoe),
      .link_data(stub_data),
      .psel(tf_psel),
      .penable(tf_penable),
      .pwrite(tf_pwrite),
      .paddr(tf_paddr),
      .pwdata(tf_pwdata),
      .pstrb(tf_pstrb),
      .pprot(tf_pprot),
      .prdata(tf_prdata),
      .pready(tf_pready),
      .pslverr(tf_pslverr)
  );

  dpf_player #(
      .N_LINKS(DPF_LINKS),
      .ADDR_W(DPF_ADDR_W),
      .ORBIT_BX(ORBIT_BX),
      .APB_LINE_OFFSET(1)
  ) u_dpf_player (
      .clk(clk),
      .cycle(cycle),
      .rst_core(dpf_rst_core),
      .rst_apb(dpf_rst_apb),
      .bx_marker(dpf_bx_marker),
      .orbit_marker(dpf_orbit_marker),
      .link_valid(played_valid),
      .link_eoe(played_eoe),
      .link_data(played_data),
      .psel(dpf_psel),
      .penable(dpf_penable),
      .pwrite(dpf_pwrite),
      .paddr(dpf_paddr),
      .pwdata(dpf_pwdata),
      .pstrb(dpf_pstrb),
      .pprot(dpf_pprot),
      .prdata(dpf_prdata),
      .pready(dpf_pready),
      .pslverr(dpf_pslverr)
  );

  // Checking
  tf_monitor u_tf_monitor (
      .clk(clk),
      .cycle(cycle),
      .rst_core(tf_rst_core),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(status),
      .irq(tf_irq)
  );

  tf_scoreboard u_tf_scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_core(tf_rst_core),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(status),
      .irq(tf_irq)
  );

  dpf_out_monitor u_dpf_monitor (
      .clk(clk),
      .cycle(cycle),
      .rst_core(dpf_rst_core),
      .rst_apb(dpf_rst_apb),
      .out_valid(dpf_out_valid),
      .out_first(dpf_out_first),
      .out_last(dpf_out_last),
      .out_data(dpf_out_data),
      .irq(dpf_irq),
      .pready(dpf_pready),
      .frame_count(frame_count),
      .frame_words(frame_words),
      .frame_first_cycle(frame_first_cycle),
      .frame_last_cycle(frame_last_cycle)
  );

  dpf_scoreboard u_dpf_scoreboard (
      .clk(clk),
      .cycle(cycle),
      .rst_core(dpf_rst_core),
      .frame_count(frame_count),
      .frame_words(frame_words),
      .frame_first_cycle(frame_first_cycle),
      .frame_last_cycle(frame_last_cycle),
      .irq(dpf_irq)
  );

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: chain: %s", cycle, text);
  endfunction

  // The words that Dahlia-PF's model was given must be the ones the track finder sends
  function automatic void check_track_links();
    for (int k = 0; k < N_OUT; k++) begin
      if (out_valid[k] !== played_valid[k] || (played_valid[k] &&
          (out_data[k] !== played_data[k] || out_eoe[k] !== played_eoe[k])))
        report($sformatf("track link %0d: valid %b eoe %b %016h, Dahlia-PF's model was given valid %b eoe %b %016h",
                         k, out_valid[k], out_eoe[k], out_data[k], played_valid[k], played_eoe[k],
                         played_data[k]));
    end
    if (status_valid === 1'b1) tracks_of_slot[cycle - 1] = int'(out_data[0][7:0]) + int'(out_data[1][7:0]);
  endfunction

  // No flag on the track links, and every track in the object balance
  function automatic void check_dpf_frame();
    int slot_start;
    int represented;
    int lost;
    slot_start = frame_last_cycle - 79 - out_offset(N_REGIONS);
    chain_frames++;
    if (frame_words[64][41:36] != 6'd0)
      report($sformatf("Dahlia-PF frame of S %0d: track link flags %b", slot_start, frame_words[64][41:36]));
    represented = 0;
    for (int i = 0; i < 64; i++) represented += int'(frame_words[i][54:53]);
    lost = int'(frame_words[64][61:52]);
    if (!tracks_of_slot.exists(slot_start)) begin
      report($sformatf("Dahlia-PF frame of S %0d has no track finder event", slot_start));
      return;
    end
    chain_tracks += tracks_of_slot[slot_start];
    if (represented + lost != tracks_of_slot[slot_start])
      report($sformatf("Dahlia-PF frame of S %0d: %0d represented + %0d lost, the track finder sent %0d tracks",
                       slot_start, represented, lost, tracks_of_slot[slot_start]));
  endfunction

  always @(posedge clk) begin
    if (cycle > 0 && cycle <= end_cycle) check_track_links();
    if (handled != frame_count) begin
      handled = frame_count;
      check_dpf_frame();
    end
  end

  function automatic int total_errors();
    return errors + u_tf_player.u_apb.errors + u_dpf_player.u_apb.errors + u_tf_monitor.errors +
        u_tf_scoreboard.errors + u_dpf_monitor.errors + u_dpf_scoreboard.errors;
  endfunction

  function automatic int total_passed();
    return u_tf_scoreboard.passed + u_dpf_scoreboard.passed + u_tf_player.u_apb.passed + u_dpf_player.u_apb.passed;
  endfunction

  initial begin
    if (!$value$plusargs("tf_stim=%s", path[0])) file_fatal("+tf_stim", 0, "plusarg missing");
    if (!$value$plusargs("tf_exp=%s", path[1])) file_fatal("+tf_exp", 0, "plusarg missing");
    if (!$value$plusargs("dpf_stim=%s", path[2])) file_fatal("+dpf_stim", 0, "plusarg missing");
    if (!$value$plusargs("dpf_exp=%s", path[3])) file_fatal("+dpf_exp", 0, "plusarg missing");
    u_tf_player.load(path[0]);
    u_tf_player.require("N_QPT", longint'(N_QPT));
    u_tf_player.require("N_PHI", longint'(N_PHI));
    u_tf_player.require("N_STUBS", longint'(N_STUBS));
    u_dpf_player.load(path[2]);
    u_dpf_player.require("N_REGIONS", longint'(N_REGIONS));
    u_dpf_player.require("N_TRK", longint'(N_TRK));
    u_dpf_player.require("OUT_OFFSET", longint'(out_offset(N_REGIONS)));
    end_cycle = u_tf_player.end_cycle;
    if (u_dpf_player.end_cycle != end_cycle) file_fatal(path[2], 0, "the two stimuli end in different cycles");
    u_tf_scoreboard.load(path[1], end_cycle);
    u_dpf_scoreboard.load(path[3], out_offset(N_REGIONS), end_cycle);
    $display("chain: %0d track finder events, %0d Dahlia-PF frames expected, %0d cycles",
             u_tf_scoreboard.expected_events, u_dpf_scoreboard.expected_events, end_cycle + 1);

    fork
      u_tf_player.run();
      u_dpf_player.run();
    join

    u_tf_scoreboard.final_check();
    u_dpf_scoreboard.final_check();
    $display("chain: %0d Dahlia-PF frames checked for track link flags and balance, %0d tracks", chain_frames,
             chain_tracks);
    if (chain_frames < u_dpf_scoreboard.expected_events || chain_tracks == 0) begin
      errors++;
      $display("ERROR: chain checked %0d frames and %0d tracks", chain_frames, chain_tracks);
    end
    finish_run(total_passed(), total_errors());
  end

  always @(posedge clk) watchdog(cycle, end_cycle, total_passed(), total_errors());

endmodule
