// Per-event results and status towards the configuration unit
interface dpf_stat_if;
  import dpf_pkg::*;

  logic event_done;
  // The configuration unit reads only the bank and the error fields of the tag.
  /* verilator lint_off UNUSEDSIGNAL */
  dpf_tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */
  dpf_causes_t causes;
  logic id_learned;

  modport source(output event_done, output tag, output causes);
  modport sink(input event_done, input tag, input causes, input id_learned);
endinterface
