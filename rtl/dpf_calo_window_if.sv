// The last 15 row slots: rows[0] is the newest, rows[WINDOW_ROWS-1] the oldest
interface dpf_calo_window_if;
  import dpf_calo_pkg::*;

  // High in the cycle in which rows[0] first holds a new row slot
  logic shift;
  dpf_calo_row_t [WINDOW_ROWS-1:0] rows;

  modport source(output shift, output rows);
  modport sink(input shift, input rows);
endinterface
