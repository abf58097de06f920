// Expected irq levels from the I lines of an expected file
module dpf_irq_expect;

  import dpf_tb_pkg::parse_dec;

  typedef struct {
    int first;
    int last;
    logic level;
  } irq_range_t;

  irq_range_t ranges[$];
  int index = 0;
  int checked = 0;
  int wrong = 0;
  int end_cycle = -1;
  bit failing = 1'b0;

  // Ranges are back to back from cycle 1
  function automatic string add(input string tokens[$]);
    longint number[3];
    irq_range_t span;
    if (tokens.size() != 4) return "I line needs first cycle, last cycle and level";
    for (int i = 0; i < 3; i++)
      if (!parse_dec(tokens[i+1], number[i])) return $sformatf("bad number '%s'", tokens[i+1]);
    if (number[0] < 1 || number[1] < number[0] || !(number[2] inside {0, 1})) return "I line out of range";
    if (ranges.size() == 0 && number[0] != 1) return "the first I line must start in cycle 1";
    if (ranges.size() > 0 && number[0] != longint'(ranges[$].last) + 1)
      return $sformatf("I line starts in cycle %0d, the one before ends in cycle %0d", number[0], ranges[$].last);
    span.first = int'(number[0]);
    span.last = int'(number[1]);
    span.level = number[2] == 1;
    ranges.push_back(span);
    return "";
  endfunction

  // Checking starts only once the ranges reach END
  function automatic string close(input int end_at);
    if (ranges.size() == 0 || ranges[$].last != end_at)
      return $sformatf("I lines must cover every cycle from 1 to END (%0d)", end_at);
    end_cycle = end_at;
    return "";
  endfunction

  // Every cycle from 1 to END, one error text per run of wrong cycles
  function automatic string check(input int cycle, input logic irq);
    bit first_wrong;
    if (cycle < 1 || cycle > end_cycle) return "";
    while (ranges[index].last < cycle) index++;
    checked++;
    if (irq === ranges[index].level) begin
      failing = 1'b0;
      return "";
    end
    wrong++;
    first_wrong = !failing;
    failing = 1'b1;
    if (!first_wrong) return "";
    return $sformatf("irq %b, expected %b in cycles %0d to %0d", irq, ranges[index].level, ranges[index].first,
                     ranges[index].last);
  endfunction

  // Error text when some cycle from 1 to END went unchecked
  function automatic string final_check();
    $display("scoreboard: irq checked in %0d cycles, wrong in %0d", checked, wrong);
    if (checked != end_cycle) return $sformatf("irq checked in %0d cycles of %0d", checked, end_cycle);
    return "";
  endfunction

endmodule
