// Expected output words from the H, K and Q lines of an expected file, checked cycle by cycle
module dpf_frame_expect
  import dpf_tb_pkg::parse_dec;
  import dpf_tb_pkg::parse_hex;
  import dpf_tb_pkg::file_fatal;
#(
    parameter int N_OUT = 2,
    parameter int HEADER_CYCLE = 199,
    parameter int MAX_LATENCY = 263
);

  typedef struct {
    logic [63:0] word;
    bit eoe;
    bit header;
    int event_cycle;
    int line;
  } word_expect_t;

  word_expect_t words[N_OUT][int];
  int last_input[int];
  int open_header[N_OUT] = '{default: -1};

  // Per event, keyed by header cycle: expected lines, lines matched, last words still due
  int event_lines[int];
  int event_matched[int];
  int event_seen[int];

  int errors = 0;
  int words_checked = 0;
  int latency_min = 1 << 30;
  int latency_max = -1;
  int latency_events = 0;

  function automatic void report(input int cycle, input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: scoreboard: %s", cycle, text);
    if (errors == 50) $display("scoreboard: later word errors are counted but not printed");
  endfunction

  function automatic string parse_word(input string tokens[$], input int line);
    longint number[3];
    logic [63:0] word;
    word_expect_t entry;
    int link;

    if (tokens[0] == "H" && tokens.size() != 4) return "H needs cycle, link and word";
    if (tokens[0] == "K" && tokens.size() != 5) return "K needs cycle, link, word and last";
    if (!parse_dec(tokens[1], number[0]) || number[0] < 1 || number[0] > 64'h3fff_ffff) return "bad cycle";
    if (!parse_dec(tokens[2], number[1]) || number[1] < 0 || number[1] >= longint'(N_OUT)) return "bad link";
    if (!parse_hex(tokens[3], 64, word)) return "bad word";
    link = int'(number[1]);
    if (words[link].exists(int'(number[0])))
      return $sformatf("two words for link %0d in cycle %0d", link, number[0]);

    entry.word = word;
    entry.line = line;
    if (tokens[0] == "H") begin
      entry.header = 1'b1;
      entry.eoe = word[7:0] == 8'd0;
      entry.event_cycle = int'(number[0]);
      open_header[link] = int'(number[0]);
    end else begin
      if (!parse_dec(tokens[4], number[2]) || !(number[2] inside {0, 1})) return "K last must be 0 or 1";
      if (open_header[link] < 0) return $sformatf("K line on link %0d before any H line", link);
      entry.header = 1'b0;
      entry.eoe = number[2] == 1;
      entry.event_cycle = open_header[link];
    end
    words[link][int'(number[0])] = entry;
    return "";
  endfunction

  // H, K and Q lines, "" or the error
  function automatic string parse(input string tokens[$], input int line);
    longint number[2];
    if (tokens[0] inside {"H", "K"}) return parse_word(tokens, line);
    if (tokens[0] != "Q") return $sformatf("unknown record '%s'", tokens[0]);
    if (tokens.size() != 3 || !parse_dec(tokens[1], number[0]) || !parse_dec(tokens[2], number[1]) ||
        number[0] < 0 || number[1] < -1)
      return "Q needs slot start and last input cycle";
    if (last_input.exists(int'(number[0]))) return $sformatf("two Q lines for S %0d", number[0]);
    last_input[int'(number[0])] = int'(number[1]);
    return "";
  endfunction

  // Frames of the event whose headers are due in cycle at, against the counts of its status
  function automatic void add_event(input string path, input int at, input int line, input int counts[N_OUT]);
    int count;
    event_lines[at] = 1;
    for (int k = 0; k < N_OUT; k++) begin
      if (!words[k].exists(at) || !words[k][at].header)
        file_fatal(path, line, $sformatf("S line in cycle %0d has no H line on link %0d", at, k));
      count = int'(words[k][at].word[7:0]);
      if (count != counts[k])
        file_fatal(path, line, $sformatf("H count %0d on link %0d, the S line gives %0d", count, k, counts[k]));

      // A core reset may cut the frame, so its words may stop early but never leave a gap
      for (int j = 1; j <= count; j++) begin
        if (!words[k].exists(at + j)) begin
          for (int later = j + 1; later <= count; later++)
            if (words[k].exists(at + later) && words[k][at+later].event_cycle == at)
              file_fatal(path, words[k][at+later].line, "gap in the words of a frame");
          break;
        end
        if (words[k][at+j].header || words[k][at+j].event_cycle != at || words[k][at+j].eoe != (j == count))
          file_fatal(path, line, $sformatf("word %0d of link %0d for the header in cycle %0d", j - 1, k, at));
        event_lines[at]++;
      end
      event_lines[at]++;
    end
    if (!last_input.exists(at - HEADER_CYCLE))
      file_fatal(path, line, $sformatf("no Q line for S %0d", at - HEADER_CYCLE));
    event_matched[at] = 0;
    event_seen[at] = N_OUT;
  endfunction

  // Every word under an event's headers, none after END
  function automatic void close(input string path, input int end_cycle);
    for (int k = 0; k < N_OUT; k++) begin
      foreach (words[k][at]) begin
        if (!event_lines.exists(words[k][at].event_cycle))
          file_fatal(path, words[k][at].line, "H line without an S line in its cycle");
        if (at > end_cycle) file_fatal(path, words[k][at].line, "word after END");
      end
    end
  endfunction

  function automatic void fail_event(input int event_cycle);
    if (event_matched.exists(event_cycle)) event_matched[event_cycle] -= 1 << 20;
  endfunction

  function automatic void match_event(input int event_cycle);
    if (event_matched.exists(event_cycle)) event_matched[event_cycle]++;
  endfunction

  function automatic bit event_passed(input int event_cycle);
    return event_matched.exists(event_cycle) && event_matched[event_cycle] == event_lines[event_cycle];
  endfunction

  // Latency from the last input word to the event's last output word, bounded when that input came at or
  // after the slot start
  function automatic void close_word(input int cycle, input int event_cycle);
    int start;
    int latency;
    if (--event_seen[event_cycle] > 0) return;
    start = event_cycle - HEADER_CYCLE;
    if (last_input[start] < start) return;
    latency = cycle - last_input[start];
    latency_events++;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency > MAX_LATENCY) begin
      report(cycle, $sformatf("S %0d: last output word %0d cycles after the last input word (cycle %0d), limit %0d",
                              start, latency, last_input[start], MAX_LATENCY));
      fail_event(event_cycle);
    end
  endfunction

  function automatic string kind(input word_expect_t entry);
    if (entry.header) return "header";
    return "word";
  endfunction

  function automatic void check(input int cycle, input logic [N_OUT-1:0] valid, input logic [N_OUT-1:0] eoe,
                                input logic [N_OUT-1:0][63:0] data);
    word_expect_t entry;
    for (int k = 0; k < N_OUT; k++) begin
      if (!words[k].exists(cycle)) begin
        if (valid[k] !== 1'b0) report(cycle, $sformatf("link %0d: unexpected word %016h (out_valid %b)", k, data[k],
                                                       valid[k]));
        continue;
      end

      entry = words[k][cycle];
      words_checked++;
      if (valid[k] !== 1'b1) begin
        report(cycle, $sformatf("link %0d: missing %s %016h (exp line %0d)", k, kind(entry), entry.word, entry.line));
        fail_event(entry.event_cycle);
        continue;
      end
      if (data[k] !== entry.word || eoe[k] !== entry.eoe) begin
        report(cycle, $sformatf("link %0d: %s expected %016h eoe %0d, seen %016h eoe %b (exp line %0d)", k,
                                kind(entry), entry.word, entry.eoe, data[k], eoe[k], entry.line));
        fail_event(entry.event_cycle);
      end else begin
        match_event(entry.event_cycle);
      end
      if (entry.eoe) close_word(cycle, entry.event_cycle);
    end
  endfunction

  function automatic void summary();
    if (latency_events > 0)
      $display("scoreboard: latency from last input word to last output word, min %0d max %0d cycles (%0d events)",
               latency_min, latency_max, latency_events);
  endfunction

endmodule
