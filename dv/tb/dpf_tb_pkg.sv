// Test file parsing helpers shared by the testbench modules
package dpf_tb_pkg;

  // Spec schedule constants
  localparam int SLOT_CYCLES = 66;
  localparam int BX_CYCLES = 11;
  localparam int DEADLINE = 79;
  localparam int FRAME_WORDS = 66;
  localparam int MAX_LATENCY = 360;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;

  // Last output word from the deadline
  function automatic int out_offset(input int n_regions);
    int lanes;
    int lane_regions;
    lanes = (n_regions + 5) / 6;
    lane_regions = (n_regions + lanes - 1) / lanes;
    return 5 + 11 * (lane_regions - 1) + 48 + 48 + 24 + 65;
  endfunction

  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == "\r";
  endfunction

  // Whitespace split
  function automatic void split(input string line, ref string tokens[$]);
    int start;
    tokens.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line.getc(i))) begin
        if (start >= 0) tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  // Decimal, optional leading minus
  function automatic bit parse_dec(input string token, output longint value);
    int first;
    byte character;
    value = 0;
    if (token.len() == 0 || token.len() > 18) return 0;
    first = (token.getc(0) == "-") ? 1 : 0;
    if (first == token.len()) return 0;
    for (int i = first; i < token.len(); i++) begin
      character = token.getc(i);
      if (character < "0" || character > "9") return 0;
      value = value * 10 + longint'(character) - 48;
    end
    if (first == 1) value = -value;
    return 1;
  endfunction

  // Hex without prefix, at most width bits
  function automatic bit parse_hex(input string token, input int width, output logic [63:0] value);
    byte character;
    logic [3:0] digit;
    value = '0;
    if (token.len() == 0 || token.len() > 16) return 0;
    for (int i = 0; i < token.len(); i++) begin
      character = token.getc(i);
      if (character >= "0" && character <= "9") digit = 4'(character - 8'd48);
      else if (character >= "a" && character <= "f") digit = 4'(character - 8'd87);
      else if (character >= "A" && character <= "F") digit = 4'(character - 8'd55);
      else return 0;
      if (value[63:60] != 4'd0) return 0;
      value = {value[59:0], digit};
    end
    if (width < 64 && (value >> width) != 64'd0) return 0;
    return 1;
  endfunction

  // Blank and comment lines carry nothing
  function automatic bit is_content(input string line);
    for (int i = 0; i < line.len(); i++) begin
      if (!is_space(line.getc(i))) return line.getc(i) != "#";
    end
    return 0;
  endfunction

  // A bad test file ends the run at once
  function automatic void file_fatal(input string path, input int line, input string text);
    $display("ERROR %s:%0d: %s", path, line, text);
    $display("0 passed, 1 failed");
    $fatal(1, "unusable test file");
  endfunction

  // Result line, any error fails the run
  function automatic void finish_run(input int passed, input int failed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test failed");
    $finish;
  endfunction

  // Ends a run that outlives END by WATCHDOG_CYCLES
  function automatic void watchdog(input int cycle, input int end_cycle, input int passed, input int failed);
    if (end_cycle < 0 || cycle < end_cycle + WATCHDOG_CYCLES) return;
    $display("ERROR cycle %0d: watchdog, END (%0d) passed by %0d cycles", cycle, end_cycle, WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  endfunction

endpackage
