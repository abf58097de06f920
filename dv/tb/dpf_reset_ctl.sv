// Reset levels from the stimulus
module dpf_reset_ctl (
    output logic rst_core,
    output logic rst_apb
);

  typedef struct {
    int cycle;
    bit core;
    bit apb;
  } level_t;

  level_t levels[$];
  int next_level = 0;

  function automatic string add(input int cycle, input bit core, input bit apb);
    level_t entry;
    if (levels.size() > 0 && levels[$].cycle == cycle) return $sformatf("two R lines for cycle %0d", cycle);
    entry.cycle = cycle;
    entry.core = core;
    entry.apb = apb;
    levels.push_back(entry);
    return "";
  endfunction

  // Both resets are held from cycle 0 until the first R line
  function automatic void drive(input int cycle);
    if (cycle == 0) begin
      rst_core = 1'b1;
      rst_apb = 1'b1;
    end
    while (next_level < levels.size() && levels[next_level].cycle <= cycle) begin
      rst_core = levels[next_level].core;
      rst_apb = levels[next_level].apb;
      next_level++;
    end
  endfunction

endmodule
