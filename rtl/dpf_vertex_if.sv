// Primary vertex of the newest event
interface dpf_vertex_if;
  import dpf_pkg::*;

  logic valid;
  logic [EVENT_ID_W-1:0] event_id;
  logic signed [Z0_W-1:0] z0;
  logic empty;

  modport source(output valid, output event_id, output z0, output empty);
  modport sink(input valid, input event_id, input z0, input empty);
endinterface
