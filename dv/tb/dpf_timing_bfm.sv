// Bunch crossing and orbit marker source
module dpf_timing_bfm
  import dpf_tb_pkg::*;
#(
    parameter int unsigned ORBIT_BX = 72
) (
    output logic bx_marker,
    output logic orbit_marker
);

  typedef struct {
    int cycle;
    bit bx;
    bit orbit;
  } override_t;

  int starts[$];
  override_t overrides[$];
  int next_start = 0;
  int next_override = 0;
  int phase = -1;
  int end_cycle = -1;

  function automatic string add_start(input int cycle);
    starts.push_back(cycle);
    return "";
  endfunction

  function automatic string add_override(input int cycle, input bit bx, input bit orbit);
    override_t entry;
    if (overrides.size() > 0 && overrides[$].cycle == cycle) return $sformatf("two TX lines for cycle %0d", cycle);
    entry.cycle = cycle;
    entry.bx = bx;
    entry.orbit = orbit;
    overrides.push_back(entry);
    return "";
  endfunction

  function automatic void set_end(input int cycle);
    end_cycle = cycle;
  endfunction

  // A later T line restarts the source with its own phase
  function automatic void drive(input int cycle);
    while (next_start < starts.size() && starts[next_start] <= cycle) begin
      phase = starts[next_start];
      next_start++;
    end
    bx_marker = 1'b0;
    orbit_marker = 1'b0;
    if (phase >= 0 && cycle <= end_cycle) begin
      bx_marker = ((cycle - phase) % BX_CYCLES) == 0;
      orbit_marker = ((cycle - phase) % (int'(ORBIT_BX) * BX_CYCLES)) == 0;
    end

    while (next_override < overrides.size() && overrides[next_override].cycle <= cycle) begin
      if (overrides[next_override].cycle == cycle) begin
        bx_marker = overrides[next_override].bx;
        orbit_marker = overrides[next_override].orbit;
      end
      next_override++;
    end
  endfunction

endmodule
