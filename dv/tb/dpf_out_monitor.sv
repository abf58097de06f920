// Output stream framing monitor
module dpf_out_monitor (
    input logic clk,
    input int cycle,
    input logic rst_core,
    input logic rst_apb,

    input logic out_valid,
    input logic out_first,
    input logic out_last,
    input logic [63:0] out_data,
    input logic irq,
    input logic pready,

    output int frame_count,
    output logic [65:0][63:0] frame_words,
    output int frame_first_cycle,
    output int frame_last_cycle
);

  int errors = 0;
  int discarded = 0;
  int completed;

  int word_index;
  int first_cycle;
  bit reset_in_frame;
  bit headless;
  logic [65:0][63:0] words;
  bit core_was_reset;
  bit apb_was_reset;

  function automatic void report(input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: monitor: %s", cycle, text);
    if (errors == 50) $display("monitor: later errors are counted but not printed");
  endfunction

  function automatic void start_frame();
    word_index = 0;
    words = '0;
    words[0] = out_data;
    first_cycle = cycle;
    reset_in_frame = rst_core === 1'b1;
  endfunction

  // A frame broken by a core reset is dropped quietly, anything else is a framing error
  function automatic void abandon(input string text);
    if (reset_in_frame) discarded++;
    else report($sformatf("%s (frame began in cycle %0d)", text, first_cycle));
    word_index = -1;
  endfunction

  assign frame_count = completed;

  // Framing state machine, one call per edge
  function automatic bit sample();
    bit complete = 1'b0;

    // Outputs mean nothing until a core reset has acted
    if (!core_was_reset) return 1'b0;
    if (apb_was_reset) begin
      if ($isunknown({out_valid, out_first, out_last, irq}))
        report($sformatf("unknown control output: valid %b first %b last %b irq %b", out_valid, out_first, out_last,
                         irq));
      if (out_valid === 1'b1 && $isunknown(out_data)) report($sformatf("unknown out_data %h", out_data));
      if (rst_apb !== 1'b1 && $isunknown(pready)) report("unknown pready");
    end
    if (word_index >= 0 && rst_core === 1'b1) reset_in_frame = 1'b1;

    if (word_index < 0) begin
      if (out_valid !== 1'b1) begin
        headless = 1'b0;
        if (out_first === 1'b1 || out_last === 1'b1)
          report($sformatf("out_first %b out_last %b while out_valid is low", out_first, out_last));
      end else if (out_first === 1'b1) begin
        headless = 1'b0;
        start_frame();
        if (out_last === 1'b1) report("out_last on word 0");
      end else if (!headless) begin
        headless = 1'b1;
        report("out_valid high outside a frame without out_first");
      end
    end else if (out_valid !== 1'b1) begin
      abandon($sformatf("out_valid low at word %0d", word_index + 1));
      if (out_first === 1'b1 || out_last === 1'b1)
        report($sformatf("out_first %b out_last %b while out_valid is low", out_first, out_last));
    end else if (out_first === 1'b1) begin
      abandon($sformatf("out_first at word %0d", word_index + 1));
      start_frame();
    end else begin
      word_index++;
      words[word_index] = out_data;
      if (word_index == 65) begin
        if (out_last !== 1'b1) begin
          abandon("out_last low on word 65");
          headless = 1'b1;
        end else begin
          complete = 1'b1;
          word_index = -1;
        end
      end else if (out_last === 1'b1) begin
        abandon($sformatf("out_last on word %0d", word_index));
      end
    end
    return complete;
  endfunction

  always @(posedge clk) begin
    if (sample()) begin
      completed <= completed + 1;
      frame_words <= words;
      frame_first_cycle <= first_cycle;
      frame_last_cycle <= cycle;
    end
    if (rst_core === 1'b1) core_was_reset <= 1'b1;
    if (rst_apb === 1'b1) apb_was_reset <= 1'b1;
  end

  initial begin
    completed = 0;
    word_index = -1;
    headless = 1'b0;
    core_was_reset = 1'b0;
    apb_was_reset = 1'b0;
  end

endmodule
