// Aligned object lanes from the event builder
interface dpf_lane_if;
  import dpf_pkg::*;

  logic first;
  logic last;
  logic [5:0] index;
  logic [N_LINKS-1:0] valid;
  logic [N_LINKS-1:0][63:0] word;
  dpf_tag_t tag;

  modport source(output first, output last, output index, output valid, output word, output tag);
  modport sink(input first, input last, input index, input valid, input word, input tag);
endinterface
