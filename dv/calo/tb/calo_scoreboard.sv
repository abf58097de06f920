// Expected words, event status, latency and irq, checked cycle by cycle
module calo_scoreboard
  import dpf_tb_pkg::parse_dec;
  import dpf_tb_pkg::parse_hex;
  import dpf_tb_pkg::split;
  import dpf_tb_pkg::is_content;
  import dpf_tb_pkg::file_fatal;
  import calo_tb_pkg::*;
#(
    parameter int OUT_DELAY = 199
) (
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
    status_t status;
    int line;
  } status_expect_t;

  status_expect_t statuses[int];
  int end_cycle = -1;
  int expected_events = -1;
  bit loaded = 1'b0;

  int errors = 0;
  int passed = 0;
  bit core_was_reset;

  dpf_frame_expect #(
      .N_OUT(N_OUT),
      .HEADER_CYCLE(OUT_DELAY),
      .MAX_LATENCY(MAX_LATENCY)
  ) u_words ();

  dpf_irq_expect u_irq ();

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: scoreboard: %s", cycle, text);
    if (errors == 50) $display("scoreboard: later errors are counted but not printed");
  endfunction

  // S cycle, then the status fields in packed order with link_flags in hex
  function automatic string parse_status(input string tokens[$], input int line);
    longint value;
    logic [63:0] flags;
    logic [STATUS_W-1:0] packed_status;
    status_expect_t entry;
    int at;

    if (tokens.size() != STATUS_FIELDS + 2)
      return $sformatf("S line has %0d fields, expected %0d", tokens.size(), STATUS_FIELDS + 2);
    if (!parse_dec(tokens[1], value) || value < longint'(OUT_DELAY) || value > 64'h3fff_ffff) return "bad cycle";
    at = int'(value);
    if (statuses.exists(at)) return $sformatf("two S lines for cycle %0d", at);

    packed_status = '0;
    for (int field = 0; field < STATUS_FIELDS; field++) begin
      if (field == FLAGS_FIELD) begin
        if (!parse_hex(tokens[field+2], FIELD_WIDTH[field], flags)) return "bad link_flags";
        value = longint'(flags);
      end else if (!parse_dec(tokens[field+2], value) || value < 0 || value >= (64'sd1 << FIELD_WIDTH[field])) begin
        return $sformatf("bad %s '%s'", STATUS_NAMES[field], tokens[field+2]);
      end
      packed_status = (packed_status << FIELD_WIDTH[field]) | STATUS_W'(value);
    end
    entry.status = status_t'(packed_status);
    entry.line = line;
    statuses[at] = entry;
    return "";
  endfunction

  function automatic string parse_line(input string tokens[$], input int line);
    longint count;
    if (expected_events >= 0) return "line after the E line";
    case (tokens[0])
      "S": return parse_status(tokens, line);
      "I": return u_irq.add(tokens);
      "E": begin
        if (tokens.size() != 2 || !parse_dec(tokens[1], count) || count < 0) return "E needs one count";
        expected_events = int'(count);
        return "";
      end
      default: return u_words.parse(tokens, line);
    endcase
  endfunction

  // Every event has its three headers in its status cycle, with the counts of its status
  function automatic void cross_check(input string path);
    int counts[N_OUT];
    foreach (statuses[at]) begin
      for (int k = 0; k < N_OUT; k++) counts[k] = header_count(statuses[at].status, k);
      u_words.add_event(path, at, statuses[at].line, counts);
      if (at > end_cycle) file_fatal(path, statuses[at].line, "S line after END");
    end
    u_words.close(path, end_cycle);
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
    loaded = 1'b1;
  endfunction

  function automatic string field_diff(input status_t expected, input status_t got);
    string text = "";
    for (int i = 0; i < STATUS_FIELDS; i++)
      if (status_field(expected, i) != status_field(got, i))
        text = {text, $sformatf(" %s %0h/%0h", STATUS_NAMES[i], status_field(expected, i), status_field(got, i))};
    return text;
  endfunction

  function automatic void check_status();
    status_expect_t entry;
    if (!statuses.exists(cycle)) begin
      if (status_valid !== 1'b0) report($sformatf("unexpected status_valid %b, status %h", status_valid, status));
      return;
    end
    entry = statuses[cycle];
    if (status_valid !== 1'b1) begin
      report($sformatf("missing status of S %0d (exp line %0d)", cycle - OUT_DELAY, entry.line));
      u_words.fail_event(cycle);
      return;
    end
    if (status_t'(status) !== entry.status) begin
      report($sformatf("status of S %0d (exp line %0d), expected/seen:%s", cycle - OUT_DELAY, entry.line,
                       field_diff(entry.status, status_t'(status))));
      u_words.fail_event(cycle);
    end else begin
      u_words.match_event(cycle);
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
      u_words.check(cycle, out_valid, out_eoe, out_data);
    end
    if (loaded) check_irq();
    if (rst_core === 1'b1) core_was_reset <= 1'b1;
  end

  function automatic void final_check();
    string text;
    foreach (statuses[at]) if (u_words.event_passed(at)) passed++;
    $display("scoreboard: %0d of %0d events matched, %0d output words checked", passed, statuses.num(),
             u_words.words_checked);
    u_words.summary();
    text = u_irq.final_check();
    if (text != "") report(text);
  endfunction

  function automatic int total_errors();
    return errors + u_words.errors;
  endfunction

  initial core_was_reset = 1'b0;

endmodule
