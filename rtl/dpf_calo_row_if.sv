// Row slots from the towers unit, and each event's tower counts
interface dpf_calo_row_if;
  import dpf_calo_pkg::*;

  // One row slot every two cycles while the timing runs
  logic valid;
  dpf_calo_row_t row;

  // Once per event, after its last row slot
  logic counts_valid;
  logic [TOWER_COUNT_W-1:0] masked;
  logic [TOWER_COUNT_W-1:0] saturated;

  modport source(output valid, output row, output counts_valid, output masked, output saturated);
  modport sink(input valid, input row, input counts_valid, input masked, input saturated);
endinterface
