// Per-event results and status towards the configuration unit
interface dpf_stat_if;
  import dpf_pkg::*;

  logic event_done;
  dpf_tag_t tag;
  dpf_causes_t causes;
  logic id_learned;

  modport source(output event_done, output tag, output causes);
  modport learn(output id_learned);
  modport sink(input event_done, input tag, input causes, input id_learned);
endinterface
