// Stimulus file player: resets, markers, input links and APB master
module dpf_player
  import dpf_tb_pkg::parse_dec;
  import dpf_tb_pkg::parse_hex;
  import dpf_tb_pkg::split;
  import dpf_tb_pkg::is_content;
  import dpf_tb_pkg::file_fatal;
  import dpf_tb_pkg::REG_IRQ_STATUS;
#(
    parameter int N_LINKS = 5,
    parameter int ADDR_W = 12,
    parameter int unsigned ORBIT_BX = 72,
    // Dahlia-PF's files give the setup cycle of an APB transfer, the track finder's the access cycle
    parameter int APB_LINE_OFFSET = 0
) (
    input logic clk,
    input int cycle,

    output logic rst_core,
    output logic rst_apb,
    output logic bx_marker,
    output logic orbit_marker,
    output logic [N_LINKS-1:0] link_valid,
    output logic [N_LINKS-1:0] link_eoe,
    output logic [N_LINKS-1:0][63:0] link_data,

    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);

  longint parameters[string];
  int end_cycle = -1;
  string path;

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

  dpf_link_bfm #(
      .N_LINKS(N_LINKS)
  ) u_link (
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data)
  );

  dpf_apb_bfm #(
      .ADDR_W(ADDR_W)
  ) u_apb (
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

  function automatic string parse_parameter(input string tokens[$]);
    longint value;
    if (tokens.size() != 3) return "P line needs a name and a value";
    if (parameters.exists(tokens[1])) return $sformatf("parameter %s given twice", tokens[1]);
    if (!parse_dec(tokens[2], value)) return $sformatf("bad value '%s' for %s", tokens[2], tokens[1]);
    parameters[tokens[1]] = value;
    if (tokens[1] == "END") begin
      if (value < 1 || value > 64'h3fff_ffff) return "END out of range";
      end_cycle = int'(value);
    end
    if (tokens[1] == "ORBIT_BX" && value != longint'(ORBIT_BX))
      return $sformatf("test is for ORBIT_BX %0d, the build has %0d", value, ORBIT_BX);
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
        if (fields != 6 || !parse_hex(tokens[2], ADDR_W, hex[0]) || !parse_hex(tokens[3], 32, hex[1]) ||
            !parse_dec(tokens[4], number[2]) || number[2] < 0 || number[2] > 15 || !parse_dec(tokens[5], number[1]) ||
            !(number[1] inside {0, 1}))
          return "W needs cycle, address, 32-bit data (hex), strobe 0 to 15 and err (0 or 1)";
        return u_apb.add(last_cycle + APB_LINE_OFFSET, line, 1'b1, hex[0][ADDR_W-1:0], hex[1][31:0], 4'(number[2]),
                         1'b0, number[1] == 1);
      end
      default: begin
        if (fields != 5 || !parse_hex(tokens[2], ADDR_W, hex[0]) || !parse_dec(tokens[4], number[1]) ||
            !(number[1] inside {0, 1}))
          return "RD needs cycle, address, data or x, and err (0 or 1)";
        check_data = !(tokens[3] inside {"x", "X"});
        hex[1] = '0;
        if (check_data && !parse_hex(tokens[3], 32, hex[1])) return "RD data must be 32-bit hex or x";
        if (!check_data && hex[0] == 64'(REG_IRQ_STATUS)) return "an IRQ_STATUS read needs its expected data";
        return u_apb.add(last_cycle + APB_LINE_OFFSET, line, 1'b0, hex[0][ADDR_W-1:0], hex[1][31:0], 4'h0,
                         check_data, number[1] == 1);
      end
    endcase
  endfunction

  // Whole file, fatal on any bad line
  function automatic void load(input string file_path);
    int fd;
    int line;
    int last_cycle;
    string text;
    string tokens[$];
    string error_text;

    path = file_path;
    fd = $fopen(path, "r");
    if (fd == 0) file_fatal(path, 0, "cannot open");
    line = 0;
    last_cycle = 0;
    while ($fgets(text, fd) > 0) begin
      line++;
      if (!is_content(text)) continue;
      split(text, tokens);
      if (tokens[0] == "P") error_text = parse_parameter(tokens);
      else error_text = parse_stimulus(tokens, line, last_cycle);
      if (error_text != "") file_fatal(path, line, error_text);
    end
    $fclose(fd);

    if (!parameters.exists("ORBIT_BX") || !parameters.exists("END"))
      file_fatal(path, line, "P lines for ORBIT_BX and END are required");
    if (last_cycle > end_cycle) file_fatal(path, line, $sformatf("stimulus in cycle %0d is after END", last_cycle));
    u_timing.set_end(end_cycle);
  endfunction

  // P line that the file must give, with the build's value
  function automatic void require(input string name, input longint value);
    if (!parameters.exists(name)) file_fatal(path, 0, $sformatf("no P line for %s", name));
    if (parameters[name] != value)
      file_fatal(path, 0, $sformatf("test is for %s %0d, the build has %0d", name, parameters[name], value));
  endfunction

  function automatic void drive(input int drive_cycle);
    u_reset.drive(drive_cycle);
    u_timing.drive(drive_cycle);
    u_link.drive(drive_cycle);
  endfunction

  // Inputs of cycle c change one time unit after the rising edge that starts it
  task automatic run();
    drive(0);
    fork
      u_apb.run();
    join_none
    while (cycle <= end_cycle) begin
      @(posedge clk);
      #1;
      drive(cycle);
    end
    wait (u_apb.done);
  endtask

endmodule
