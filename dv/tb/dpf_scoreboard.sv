// Expected frame scoreboard
module dpf_scoreboard
  import dpf_tb_pkg::*;
(
    input logic clk,
    input int cycle,
    input logic rst_core,

    input int frame_count,
    input logic [65:0][63:0] frame_words,
    input int frame_first_cycle,
    input int frame_last_cycle,
    input logic irq
);

  typedef struct {
    int slot_start;
    int last_cycle;
    int last_input_cycle;
    int n_input;
    int epoch;
    int line;
    logic [65:0][63:0] words;
  } expect_t;

  expect_t expects[$];
  int slot_of_last_cycle[int];
  int lines_of_slot[int][$];
  bit optional_slot[int];
  int received[int];
  int expected_events = -1;

  int errors = 0;
  int passed = 0;
  int unchecked = 0;

  // Measured figures
  int deadline_latency_min = 1 << 30;
  int deadline_latency_max = -1;
  int input_latency_max = -1;
  int spacing_min = 1 << 30;
  int spacing_max = -1;
  int handled;

  bit have_previous = 1'b0;
  int previous_epoch;
  int previous_last_cycle;
  int last_reset_cycle;

  dpf_irq_expect u_irq ();

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: scoreboard: %s", cycle, text);
    if (errors == 50) $display("scoreboard: later errors are counted but not printed");
  endfunction

  // Registers one event's S and last cycle, returns an error text or ""
  function automatic string add_event(input int slot_start, input int last_cycle, input int offset);
    if (last_cycle != slot_start + DEADLINE + offset)
      return $sformatf("last cycle %0d is not S + %0d + OUT_OFFSET (%0d) for S %0d", last_cycle, DEADLINE,
                       offset, slot_start);
    if (slot_of_last_cycle.exists(last_cycle) && slot_of_last_cycle[last_cycle] != slot_start)
      return $sformatf("last cycle %0d given for two slots", last_cycle);
    slot_of_last_cycle[last_cycle] = slot_start;
    return "";
  endfunction

  function automatic string parse_line(input string tokens[$], input int line, input int offset);
    longint number[5];
    logic [63:0] word;
    expect_t entry;
    string text;

    if (expected_events >= 0) return "line after the E line";

    if (tokens[0] == "F") begin
      if (tokens.size() != 6 + FRAME_WORDS) return $sformatf("F line has %0d fields, expected 72", tokens.size());
      for (int i = 0; i < 5; i++) if (!parse_dec(tokens[i+1], number[i])) return $sformatf("bad number '%s'", tokens[i+1]);
      if (number[0] < 0 || number[3] < 0 || number[4] < 0 || number[4] > 255 || number[2] < -1)
        return "field out of range";
      entry.slot_start = int'(number[0]);
      entry.last_cycle = int'(number[1]);
      entry.last_input_cycle = int'(number[2]);
      entry.n_input = int'(number[3]);
      entry.epoch = int'(number[4]);
      entry.line = line;
      for (int i = 0; i < FRAME_WORDS; i++) begin
        if (!parse_hex(tokens[i+6], 64, word)) return $sformatf("bad word %0d '%s'", i, tokens[i+6]);
        entry.words[i] = word;
      end
      text = add_event(entry.slot_start, entry.last_cycle, offset);
      if (text != "") return text;
      if (lines_of_slot.exists(entry.slot_start)) begin
        foreach (lines_of_slot[entry.slot_start][i])
          if (expects[lines_of_slot[entry.slot_start][i]].epoch == entry.epoch)
            return $sformatf("second F line for S %0d with epoch %0d", entry.slot_start, entry.epoch);
      end
      lines_of_slot[entry.slot_start].push_back(expects.size());
      expects.push_back(entry);
      return "";
    end

    if (tokens[0] == "O") begin
      if (tokens.size() != 3) return "O line needs S and last cycle";
      for (int i = 0; i < 2; i++) if (!parse_dec(tokens[i+1], number[i])) return $sformatf("bad number '%s'", tokens[i+1]);
      text = add_event(int'(number[0]), int'(number[1]), offset);
      if (text != "") return text;
      optional_slot[int'(number[0])] = 1'b1;
      return "";
    end

    if (tokens[0] == "I") return u_irq.add(tokens);

    if (tokens[0] == "E") begin
      if (tokens.size() != 2 || !parse_dec(tokens[1], number[0]) || number[0] < 0) return "E line needs one count";
      if (number[0] != longint'(lines_of_slot.num()))
        return $sformatf("E says %0d events, the F lines hold %0d", number[0], lines_of_slot.num());
      expected_events = int'(number[0]);
      return "";
    end

    return $sformatf("unknown record '%s'", tokens[0]);
  endfunction

  // Reads the whole expected file, fatal on any bad line
  function automatic void load(input string path, input int offset, input int end_cycle);
    int fd;
    int line;
    string text;
    string tokens[$];
    string error_text;

    fd = $fopen(path, "r");
    if (fd == 0) file_fatal(path, 0, "cannot open");
    line = 0;
    while ($fgets(text, fd) > 0) begin
      line++;
      if (!is_content(text)) continue;
      split(text, tokens);
      error_text = parse_line(tokens, line, offset);
      if (error_text != "") file_fatal(path, line, error_text);
    end
    $fclose(fd);
    if (expected_events < 0) file_fatal(path, line, "no E line");
    error_text = u_irq.close(end_cycle);
    if (error_text != "") file_fatal(path, line, error_text);

    foreach (lines_of_slot[slot_start]) begin
      if (!optional_slot.exists(slot_start) && slot_start + DEADLINE + offset > end_cycle)
        file_fatal(path, expects[lines_of_slot[slot_start][0]].line,
                   $sformatf("frame of S %0d ends after END (%0d)", slot_start, end_cycle));
    end
  endfunction

  function automatic string epoch_list(input int slot_start);
    string text = "";
    foreach (lines_of_slot[slot_start][i]) text = {text, $sformatf(" %0d", expects[lines_of_slot[slot_start][i]].epoch)};
    return text;
  endfunction

  // Content, latency and object balance against one F line
  function automatic void compare(input expect_t entry);
    int first_diff = -1;
    int differing = 0;
    int represented = 0;
    int lost;

    for (int i = 0; i < FRAME_WORDS; i++) begin
      if (frame_words[i] !== entry.words[i]) begin
        if (first_diff < 0) first_diff = i;
        differing++;
      end
    end
    if (first_diff >= 0)
      report($sformatf("S %0d epoch %0d (exp line %0d): word %0d expected %016h seen %016h, %0d words differ",
                       entry.slot_start, entry.epoch, entry.line, first_diff, entry.words[first_diff],
                       frame_words[first_diff], differing));
    else passed++;

    if (entry.last_input_cycle >= 0 && entry.last_cycle - entry.last_input_cycle > MAX_LATENCY)
      report($sformatf("S %0d: %0d cycles from last input (cycle %0d) to last output word, limit %0d",
                       entry.slot_start, entry.last_cycle - entry.last_input_cycle, entry.last_input_cycle,
                       MAX_LATENCY));

    if (frame_last_cycle - entry.slot_start - 79 < deadline_latency_min)
      deadline_latency_min = frame_last_cycle - entry.slot_start - 79;
    if (frame_last_cycle - entry.slot_start - 79 > deadline_latency_max)
      deadline_latency_max = frame_last_cycle - entry.slot_start - 79;
    if (entry.last_input_cycle >= 0 && frame_last_cycle - entry.last_input_cycle > input_latency_max)
      input_latency_max = frame_last_cycle - entry.last_input_cycle;

    for (int i = 0; i < 64; i++) represented += int'(frame_words[i][54:53]);
    lost = int'(frame_words[64][61:52]);

    // An output candidate always counts its own position object, so it represents 1 or 2
    for (int i = 0; i < 64; i++) begin
      if (frame_words[i] != 64'd0 && !(frame_words[i][54:53] inside {2'd1, 2'd2}))
        report($sformatf("S %0d: candidate %0d represents %0d objects", entry.slot_start, i,
                         frame_words[i][54:53]));
    end
    if (represented + lost != entry.n_input)
      report($sformatf("S %0d: object balance, %0d represented + %0d lost != %0d input objects", entry.slot_start,
                       represented, lost, entry.n_input));
  endfunction

  // Epochs only step up by one, at BX 0, and restart at 0 after a core reset
  function automatic void check_epoch(input int epoch, input int bx);
    int step;
    bit across_reset;
    across_reset = !have_previous || last_reset_cycle >= previous_last_cycle;
    if (across_reset) begin
      if (last_reset_cycle >= 0 && last_reset_cycle < frame_first_cycle && epoch != 0)
        report($sformatf("first frame after core reset (cycle %0d) carries epoch %0d", last_reset_cycle, epoch));
    end else begin
      step = (epoch - previous_epoch + 256) % 256;
      if (step >= 128) report($sformatf("epoch went back from %0d to %0d", previous_epoch, epoch));
      else if (step != 0 && bx != 0) report($sformatf("epoch changed from %0d to %0d at BX %0d", previous_epoch, epoch, bx));
      else if (step > 1 && frame_last_cycle - previous_last_cycle == SLOT_CYCLES)
        report($sformatf("epoch jumped from %0d to %0d between consecutive frames", previous_epoch, epoch));
    end
    have_previous = 1'b1;
    previous_epoch = epoch;
    previous_last_cycle = frame_last_cycle;
  endfunction

  function automatic void check_frame();
    int slot_start;
    int epoch;
    int bx;
    int chosen = -1;

    epoch = int'(frame_words[64][35:28]);
    bx = int'(frame_words[64][27:16]);
    if (have_previous && last_reset_cycle < previous_last_cycle) begin
      if (frame_last_cycle - previous_last_cycle < spacing_min) spacing_min = frame_last_cycle - previous_last_cycle;
      if (frame_last_cycle - previous_last_cycle > spacing_max) spacing_max = frame_last_cycle - previous_last_cycle;
    end
    check_epoch(epoch, bx);

    if (!slot_of_last_cycle.exists(frame_last_cycle)) begin
      report($sformatf("unexpected frame ending in cycle %0d (trailer BX %0d epoch %0d)", frame_last_cycle, bx, epoch));
      return;
    end
    slot_start = slot_of_last_cycle[frame_last_cycle];
    if (received.exists(slot_start)) begin
      report($sformatf("second frame for S %0d", slot_start));
      return;
    end
    received[slot_start] = 1;

    if (!lines_of_slot.exists(slot_start)) begin
      unchecked++;
      return;
    end
    foreach (lines_of_slot[slot_start][i])
      if (expects[lines_of_slot[slot_start][i]].epoch == epoch) chosen = lines_of_slot[slot_start][i];
    if (chosen < 0) begin
      report($sformatf("S %0d: epoch %0d not allowed (allowed:%s)", slot_start, epoch, epoch_list(slot_start)));
      return;
    end
    compare(expects[chosen]);
  endfunction

  // Every required event arrived
  function automatic void final_check();
    int missing = 0;
    string text;
    foreach (lines_of_slot[slot_start]) begin
      if (!optional_slot.exists(slot_start) && !received.exists(slot_start)) begin
        missing++;
        report($sformatf("missing frame of S %0d (last word due in cycle %0d)", slot_start,
                         expects[lines_of_slot[slot_start][0]].last_cycle));
      end
    end
    if (missing > 0) $display("scoreboard: %0d of %0d expected frames missing", missing, expected_events);
    $display("scoreboard: latency from deadline %0d to %0d cycles, from last input word at most %0d cycles",
             deadline_latency_min, deadline_latency_max, input_latency_max);
    $display("scoreboard: frame spacing %0d to %0d cycles", spacing_min, spacing_max);
    text = u_irq.final_check();
    if (text != "") report(text);
  endfunction

  function automatic void check_irq();
    string text;
    text = u_irq.check(cycle, irq);
    if (text != "") report(text);
  endfunction

  // Frames arrive one edge after the monitor completes them
  function automatic void take();
    if (handled != frame_count) begin
      handled = frame_count;
      check_frame();
    end
    if (rst_core === 1'b1) last_reset_cycle = cycle;
  endfunction

  always @(posedge clk) begin
    take();
    check_irq();
  end

  initial begin
    handled = 0;
    last_reset_cycle = -1;
  end

endmodule
