// Expected words, status, latency and irq, checked cycle by cycle
module tf_scoreboard
  import dpf_tb_pkg::parse_dec;
  import dpf_tb_pkg::parse_hex;
  import dpf_tb_pkg::split;
  import dpf_tb_pkg::is_content;
  import dpf_tb_pkg::file_fatal;
  import tf_tb_pkg::*;
(
    input logic clk,
    input int cycle,
    input logic rst_core,

    input logic [N_OUT-1:0] out_valid,
    input logic [N_OUT-1:0] out_eoe,
    input logic [N_OUT-1:0][63:0] out_data,
    input logic status_valid,
    input logic [STATUS_W-1:0] status,
    input logic irq
);

  typedef struct {
    logic [63:0] word;
    bit eoe;
    bit header;
    int event_cycle;
    int line;
  } word_expect_t;

  typedef struct {
    status_t status;
    int line;
  } status_expect_t;

  word_expect_t words[N_OUT][int];
  status_expect_t statuses[int];
  int last_input[int];
  int open_header[N_OUT];
  int end_cycle = -1;
  int expected_events = -1;
  bit loaded = 1'b0;

  // Per event, keyed by header cycle: expected lines, lines matched, eoe words still due
  int event_lines[int];
  int event_matched[int];
  int event_seen[int];

  int errors = 0;
  int passed = 0;
  int words_checked = 0;
  int latency_min = 1 << 30;
  int latency_max = -1;
  int latency_events = 0;
  bit core_was_reset = 1'b0;

  dpf_irq_expect u_irq ();

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: scoreboard: %s", cycle, text);
    if (errors == 50) $display("scoreboard: later errors are counted but not printed");
  endfunction

  function automatic string parse_words(input string tokens[$], input int line);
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

  function automatic string parse_status(input string tokens[$], input int line);
    longint value;
    logic [63:0] flags;
    status_expect_t entry;
    int at;

    if (tokens.size() != 20) return $sformatf("S line has %0d fields, expected 20", tokens.size());
    if (!parse_dec(tokens[1], value) || value < longint'(HEADER_CYCLE) || value > 64'h3fff_ffff) return "bad cycle";
    at = int'(value);
    if (statuses.exists(at)) return $sformatf("two S lines for cycle %0d", at);
    entry.line = line;
    entry.status = '0;
    if (!parse_hex(tokens[6], 18, flags)) return "bad link_flags";
    entry.status.link_flags = flags[17:0];
    for (int i = 2; i < 20; i++) begin
      if (i == 6) continue;
      if (!parse_dec(tokens[i], value) || value < 0) return $sformatf("bad field %0d '%s'", i, tokens[i]);
      case (i)
        2: entry.status.event_id = 16'(value);
        3: entry.status.bx = 12'(value);
        4: entry.status.epoch = 8'(value);
        5: entry.status.id_learned = 1'(value);
        7: entry.status.timing_err = 1'(value);
        8: entry.status.dropped = 10'(value);
        9: entry.status.overflow = 15'(value);
        10, 11: entry.status.candidates[i-10] = 11'(value);
        12, 13: entry.status.truncated[i-12] = 11'(value);
        14, 15: entry.status.rejected[i-14] = 7'(value);
        16, 17: entry.status.duplicates[i-16] = 7'(value);
        default: entry.status.tracks[i-18] = 7'(value);
      endcase
    end
    statuses[at] = entry;
    return "";
  endfunction

  function automatic string parse_line(input string tokens[$], input int line);
    longint number[2];

    if (expected_events >= 0) return "line after the E line";
    case (tokens[0])
      "H", "K": return parse_words(tokens, line);
      "S": return parse_status(tokens, line);
      "Q": begin
        if (tokens.size() != 3 || !parse_dec(tokens[1], number[0]) || !parse_dec(tokens[2], number[1]) ||
            number[0] < 0 || number[1] < -1)
          return "Q needs slot start and last input cycle";
        if (last_input.exists(int'(number[0]))) return $sformatf("two Q lines for S %0d", number[0]);
        last_input[int'(number[0])] = int'(number[1]);
        return "";
      end
      "I": return u_irq.add(tokens);
      "E": begin
        if (tokens.size() != 2 || !parse_dec(tokens[1], number[0]) || number[0] < 0) return "E needs one count";
        expected_events = int'(number[0]);
        return "";
      end
      default: return $sformatf("unknown record '%s'", tokens[0]);
    endcase
  endfunction

  // Frames must match their S lines word for word in count and timing
  function automatic void cross_check(input string path);
    int header_of[int];
    foreach (statuses[at]) begin
      event_lines[at] = 1;
      for (int k = 0; k < N_OUT; k++) begin
        if (!words[k].exists(at) || !words[k][at].header)
          file_fatal(path, statuses[at].line, $sformatf("S line in cycle %0d has no H line on link %0d", at, k));
        if (words[k][at].word[7:0] != 8'(statuses[at].status.tracks[k]))
          file_fatal(path, statuses[at].line, $sformatf("H count on link %0d differs from trk%0d", k, k));
        // A core reset may cut the frame, so the tracks may stop early but never leave a gap
        for (int j = 1; j <= int'(words[k][at].word[7:0]); j++) begin
          if (!words[k].exists(at + j)) begin
            for (int later = j + 1; later <= int'(words[k][at].word[7:0]); later++)
              if (words[k].exists(at + later) && words[k][at+later].event_cycle == at)
                file_fatal(path, words[k][at+later].line, "gap in the tracks of a frame");
            break;
          end
          if (words[k][at+j].header || words[k][at+j].event_cycle != at ||
              words[k][at+j].eoe != (j == int'(words[k][at].word[7:0])))
            file_fatal(path, statuses[at].line, $sformatf("track %0d of link %0d for the header in cycle %0d", j - 1,
                                                          k, at));
          event_lines[at]++;
        end
        event_lines[at]++;
      end
      if (!last_input.exists(at - HEADER_CYCLE))
        file_fatal(path, statuses[at].line, $sformatf("no Q line for S %0d", at - HEADER_CYCLE));
      if (at > end_cycle) file_fatal(path, statuses[at].line, "S line after END");
      header_of[at] = 1;
    end
    for (int k = 0; k < N_OUT; k++) begin
      foreach (words[k][at]) begin
        if (!header_of.exists(words[k][at].event_cycle))
          file_fatal(path, words[k][at].line, "H line without an S line in its cycle");
        if (at > end_cycle) file_fatal(path, words[k][at].line, "word after END");
      end
    end
    if (expected_events != statuses.num())
      file_fatal(path, 0, $sformatf("E says %0d events, the file has %0d S lines", expected_events, statuses.num()));
  endfunction

  function automatic void load(input string path, input int end_at);
    int fd;
    int line;
    string text;
    string tokens[$];
    string error_text;

    end_cycle = end_at;
    for (int k = 0; k < N_OUT; k++) open_header[k] = -1;
    fd = $fopen(path, "r");
    if (fd == 0) file_fatal(path, 0, "cannot open");
    line = 0;
    while ($fgets(text, fd) > 0) begin
      line++;
      if (!is_content(text)) continue;
      split(text, tokens);
      error_text = parse_line(tokens, line);
      if (error_text != "") file_fatal(path, line, error_text);
    end
    $fclose(fd);
    if (expected_events < 0) file_fatal(path, line, "no E line");
    error_text = u_irq.close(end_cycle);
    if (error_text != "") file_fatal(path, line, error_text);
    cross_check(path);
    foreach (statuses[at]) begin
      event_matched[at] = 0;
      event_seen[at] = N_OUT;
    end
    loaded = 1'b1;
  endfunction

  function automatic string field_diff(input status_t expected, input status_t got);
    longint want[STATUS_FIELDS];
    longint have[STATUS_FIELDS];
    string text = "";
    status_fields(expected, want);
    status_fields(got, have);
    for (int i = 0; i < STATUS_FIELDS; i++)
      if (want[i] != have[i]) text = {text, $sformatf(" %s %0h/%0h", status_name(i), want[i], have[i])};
    return text;
  endfunction

  function automatic void fail_event(input int event_cycle);
    if (event_matched.exists(event_cycle)) event_matched[event_cycle] -= 1 << 20;
  endfunction

  function automatic void match_event(input int event_cycle);
    if (event_matched.exists(event_cycle)) event_matched[event_cycle]++;
  endfunction

  // Latency from the last input word to the event's last output word
  function automatic void close_word(input int event_cycle);
    int start;
    int latency;
    if (--event_seen[event_cycle] > 0) return;
    start = event_cycle - HEADER_CYCLE;
    if (last_input[start] < 0) return;
    latency = cycle - last_input[start];
    latency_events++;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency > MAX_LATENCY) begin
      report($sformatf("S %0d: %0d cycles from the last input word (cycle %0d) to the last output word, limit %0d",
                       start, latency, last_input[start], MAX_LATENCY));
      fail_event(event_cycle);
    end
  endfunction

  function automatic void check_words();
    word_expect_t entry;
    for (int k = 0; k < N_OUT; k++) begin
      if (!words[k].exists(cycle)) begin
        if (out_valid[k] !== 1'b0)
          report($sformatf("link %0d: unexpected word %016h (out_valid %b)", k, out_data[k], out_valid[k]));
        continue;
      end
      entry = words[k][cycle];
      words_checked++;
      if (out_valid[k] !== 1'b1) begin
        report($sformatf("link %0d: missing %s %016h (exp line %0d)", k, entry.header ? "header" : "track",
                         entry.word, entry.line));
        fail_event(entry.event_cycle);
        continue;
      end
      if (out_data[k] !== entry.word || out_eoe[k] !== entry.eoe) begin
        report($sformatf("link %0d: %s expected %016h eoe %0d, seen %016h eoe %b (exp line %0d)", k,
                         entry.header ? "header" : "track", entry.word, entry.eoe, out_data[k], out_eoe[k],
                         entry.line));
        fail_event(entry.event_cycle);
      end else begin
        match_event(entry.event_cycle);
      end
      if (entry.eoe) close_word(entry.event_cycle);
    end
  endfunction

  function automatic void check_status();
    status_expect_t entry;
    if (!statuses.exists(cycle)) begin
      if (status_valid !== 1'b0) report($sformatf("unexpected status_valid %b, status %h", status_valid, status));
      return;
    end
    entry = statuses[cycle];
    if (status_valid !== 1'b1) begin
      report($sformatf("missing status of S %0d (exp line %0d)", cycle - HEADER_CYCLE, entry.line));
      fail_event(cycle);
      return;
    end
    if (status_t'(status) !== entry.status) begin
      report($sformatf("status of S %0d (exp line %0d), expected/seen:%s", cycle - HEADER_CYCLE, entry.line,
                       field_diff(entry.status, status_t'(status))));
      fail_event(cycle);
    end else begin
      match_event(cycle);
    end
  endfunction

  function automatic void check_irq();
    string text;
    text = u_irq.check(cycle, irq);
    if (text != "") report(text);
  endfunction

  always @(posedge clk) begin
    if (loaded && core_was_reset && cycle <= end_cycle) begin
      check_status();
      check_words();
    end
    if (loaded) check_irq();
    if (rst_core === 1'b1) core_was_reset <= 1'b1;
  end

  function automatic void final_check();
    string text;
    foreach (statuses[at]) if (event_matched[at] == event_lines[at]) passed++;
    $display("scoreboard: %0d of %0d events matched, %0d output words checked", passed, statuses.num(),
             words_checked);
    if (latency_events > 0)
      $display("scoreboard: latency from last input word to last output word, min %0d max %0d cycles (%0d events)",
               latency_min, latency_max, latency_events);
    text = u_irq.final_check();
    if (text != "") report(text);
  endfunction

endmodule
