// Framing of output links whose header gives the count of the words that follow
module dpf_frame_monitor #(
    parameter int N_OUT = 2
);

  int errors = 0;
  int frames = 0;
  int cut = 0;

  // Open frame per link: words still due, -1 when closed
  int remaining[N_OUT] = '{default: -1};
  int header_cycle[N_OUT] = '{default: -1};
  int header_count[N_OUT] = '{default: 0};

  // Word of each link in the cycle last sampled: -1 none, 0 header, i + 1 word i after the header
  int position[N_OUT] = '{default: -1};

  function automatic void report(input int cycle, input string text);
    errors++;
    if (errors <= 50) $display("ERROR cycle %0d: monitor: %s", cycle, text);
    if (errors == 50) $display("monitor: later framing errors are counted but not printed");
  endfunction

  function automatic void sample(input int cycle, input logic rst_core, input logic [N_OUT-1:0] valid,
                                 input logic [N_OUT-1:0] eoe, input logic [N_OUT-1:0][63:0] data);
    for (int k = 0; k < N_OUT; k++) begin
      position[k] = -1;

      // A core reset ends an open frame without output
      if (remaining[k] >= 0 && rst_core === 1'b1) begin
        remaining[k] = -1;
        cut++;
      end

      if (valid[k] !== 1'b1) begin
        if (remaining[k] >= 0) begin
          report(cycle, $sformatf("link %0d: out_valid low with %0d words of the frame from cycle %0d still due", k,
                                  remaining[k], header_cycle[k]));
          remaining[k] = -1;
        end
        continue;
      end
      if ($isunknown(data[k])) report(cycle, $sformatf("link %0d: unknown out_data", k));

      if (remaining[k] < 0) begin
        position[k] = 0;
        header_cycle[k] = cycle;
        header_count[k] = int'(data[k][7:0]);
        remaining[k] = header_count[k];
      end else begin
        position[k] = header_count[k] - remaining[k] + 1;
        remaining[k]--;
      end
      if (eoe[k] !== (remaining[k] == 0))
        report(cycle, $sformatf("link %0d: out_eoe %b with %0d words of the frame from cycle %0d still due", k,
                                eoe[k], remaining[k], header_cycle[k]));
      if (remaining[k] == 0) begin
        remaining[k] = -1;
        frames++;
      end
    end
  endfunction

endmodule
