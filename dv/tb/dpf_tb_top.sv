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

  // Clock and cycle count
  initial begin
    cycle = 0;
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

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
  dpf_reset_ctl u_reset (
      .rst_core(rst_core),
      .rst_apb(rst_apb)
  );

  dpf_timing_bfm #(
      .ORBIT_BX(ORBIT_BX)
  ) u_timing (
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker)
  );

  dpf_link_bfm u_link (
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data)
  );

  dpf_apb_bfm u_apb (
      .clk(clk),
      .cycle(cycle),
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

  // Stimulus file
  function automatic string parse_parameter(input string tokens[$], ref bit seen[string]);
    longint value;
    if (tokens.size() != 3) return "P line needs a name and a value";
    if (seen.exists(tokens[1])) return $sformatf("parameter %s given twice", tokens[1]);
    seen[tokens[1]] = 1'b1;
    if (!(tokens[1] inside {"N_REGIONS", "N_TRK", "ORBIT_BX", "END", "OUT_OFFSET"})) return "";
    if (!parse_dec(tokens[2], value)) return $sformatf("bad value '%s' for %s", tokens[2], tokens[1]);
    case (tokens[1])
      "N_REGIONS":
      if (value != longint'(N_REGIONS))
        return $sformatf("test is for N_REGIONS %0d, build has %0d", value, N_REGIONS);
      "N_TRK":
      if (value != longint'(N_TRK)) return $sformatf("test is for N_TRK %0d, build has %0d", value, N_TRK);
      "ORBIT_BX":
      if (value != longint'(ORBIT_BX)) return $sformatf("test is for ORBIT_BX %0d, build has %0d", value, ORBIT_BX);
      "OUT_OFFSET":
      if (value != longint'(out_offset(N_REGIONS)))
        return $sformatf("OUT_OFFSET %0d, the schedule gives %0d", value, out_offset(N_REGIONS));
      default: begin
        if (value < 0 || value > 64'h3fff_ffff) return "END out of range";
        end_cycle = int'(value);
      end
    endcase
    return "";
  endfunction

  function automatic string parse_stimulus(input string tokens[$], input int line, ref int last_cycle);
    longint number[3];
    logic [63:0] hex[2];
    bit check_data;
    int fields;

    fields = tokens.size();
    if (!(tokens[0] inside {"R", "T", "TX", "L", "W", "RD"})) return $sformatf("unknown record '%s'", tokens[0]);
    if (fields < 2 || !parse_dec(tokens[1], number[0]) || number[0] < 0 || number[0] > 64'h3fff_ffff)
      return "bad cycle";
    if (int'(number[0]) < last_cycle) return $sformatf("cycle %0d after cycle %0d", number[0], last_cycle);
    last_cycle = int'(number[0]);

    case (tokens[0])
      "R": begin
        if (fields != 4 || !parse_dec(tokens[2], number[1]) || !parse_dec(tokens[3], number[2]) ||
            !(number[1] inside {0, 1}) || !(number[2] inside {0, 1}))
          return "R needs cycle, rst_core and rst_apb (0 or 1)";
        return u_reset.add(last_cycle, number[1] == 1, number[2] == 1);
      end
      "T": begin
        if (fields != 2) return "T needs only a cycle";
        return u_timing.add_start(last_cycle);
      end
      "TX": begin
        if (fields != 4 || !parse_dec(tokens[2], number[1]) || !parse_dec(tokens[3], number[2]) ||
            !(number[1] inside {0, 1}) || !(number[2] inside {0, 1}))
          return "TX needs cycle, bx and orbit (0 or 1)";
        return u_timing.add_override(last_cycle, number[1] == 1, number[2] == 1);
      end
      "L": begin
        if (fields != 5 || !parse_dec(tokens[2], number[1]) || !parse_dec(tokens[3], number[2]) ||
            !(number[2] inside {0, 1}) || !parse_hex(tokens[4], 64, hex[0]))
          return "L needs cycle, link, eoe (0 or 1) and a 64-bit hex word";
        return u_link.add(last_cycle, int'(number[1]), number[2] == 1, hex[0]);
      end
      "W": begin
        if (fields != 6 || !parse_hex(tokens[2], 12, hex[0]) || !parse_hex(tokens[3], 32, hex[1]) ||
            !parse_dec(tokens[4], number[2]) || number[2] < 0 || number[2] > 15 || !parse_dec(tokens[5], number[1]) ||
            !(number[1] inside {0, 1}))
          return "W needs cycle, 12-bit address, 32-bit data (hex), strobe 0 to 15 and err (0 or 1)";
        return u_apb.add(last_cycle, line, 1'b1, hex[0][11:0], hex[1][31:0], 4'(number[2]), 1'b0, number[1] == 1);
      end
      default: begin
        if (fields != 5 || !parse_hex(tokens[2], 12, hex[0]) || !parse_dec(tokens[4], number[1]) ||
            !(number[1] inside {0, 1}))
          return "RD needs cycle, 12-bit address, data or x, and err (0 or 1)";
        check_data = !(tokens[3] inside {"x", "X"});
        hex[1] = '0;
        if (check_data && !parse_hex(tokens[3], 32, hex[1])) return "RD data must be 32-bit hex or x";
        if (!check_data && hex[0][11:0] == REG_IRQ_STATUS) return "an IRQ_STATUS read needs its expected data";
        return u_apb.add(last_cycle, line, 1'b0, hex[0][11:0], hex[1][31:0], 4'h0, check_data, number[1] == 1);
      end
    endcase
  endfunction

  function automatic void load_stimulus(input string path);
    int fd;
    int line;
    int last_cycle;
    string text;
    string tokens[$];
    string error_text;
    bit seen[string];

    fd = $fopen(path, "r");
    if (fd == 0) file_fatal(path, 0, "cannot open");
    line = 0;
    last_cycle = 0;
    while ($fgets(text, fd) > 0) begin
      line++;
      if (!is_content(text)) continue;
      split(text, tokens);
      if (tokens[0] == "P") error_text = parse_parameter(tokens, seen);
      else error_text = parse_stimulus(tokens, line, last_cycle);
      if (error_text != "") file_fatal(path, line, error_text);
    end
    $fclose(fd);

    if (!seen.exists("N_REGIONS") || !seen.exists("N_TRK") || !seen.exists("ORBIT_BX") || !seen.exists("END"))
      file_fatal(path, line, "P lines for N_REGIONS, N_TRK, ORBIT_BX and END are required");
    if (last_cycle > end_cycle) file_fatal(path, line, $sformatf("stimulus in cycle %0d is after END", last_cycle));
    u_timing.set_end(end_cycle);
  endfunction

  function automatic void drive(input int drive_cycle);
    u_reset.drive(drive_cycle);
    u_timing.drive(drive_cycle);
    u_link.drive(drive_cycle);
  endfunction

  function automatic int total_errors();
    return errors + u_apb.errors + u_monitor.errors + u_scoreboard.errors;
  endfunction

  // Player: inputs of cycle c change one time unit after the rising edge that starts it
  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) file_fatal("+stim", 0, "plusarg missing");
    if (!$value$plusargs("exp=%s", exp_path)) file_fatal("+exp", 0, "plusarg missing");
    load_stimulus(stim_path);
    u_scoreboard.load(exp_path, out_offset(N_REGIONS), end_cycle);
    $display("testbench: %s, %0d expected events, %0d cycles", stim_path, u_scoreboard.expected_events,
             end_cycle + 1);

    drive(0);
    fork
      u_apb.run();
    join_none
    while (cycle <= end_cycle) begin
      @(posedge clk);
      #1;
      drive(cycle);
    end

    // One more edge lets the scoreboard take the frame that ends in END
    @(posedge clk);
    #1;
    wait (u_apb.done);

    u_scoreboard.final_check();
    if (u_monitor.discarded > 0) $display("monitor: %0d frames cut by core reset", u_monitor.discarded);
    if (u_scoreboard.unchecked > 0) $display("scoreboard: %0d optional frames checked for framing only",
                                             u_scoreboard.unchecked);
    if (u_scoreboard.passed == 0 && u_apb.checks == 0) begin
      errors++;
      $display("ERROR: the test checked no frame and no APB access");
    end
    $display("%0d passed, %0d failed", u_scoreboard.passed, total_errors());
    if (total_errors() != 0) $fatal(1, "test failed");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (end_cycle >= 0 && cycle >= end_cycle + WATCHDOG_CYCLES) begin
      $display("ERROR cycle %0d: watchdog, END (%0d) passed by %0d cycles", cycle, end_cycle, WATCHDOG_CYCLES);
      $display("%0d passed, %0d failed", u_scoreboard.passed, total_errors() + 1);
      $fatal(1, "watchdog");
    end
  end

endmodule
