// Sorted sector output of one event, handed from the sorter to the output formatter
interface dpf_sorted_if;
  import dpf_pkg::*;

  logic valid;
  dpf_tag_t tag;
  logic [63:0] word[N_OUT];
  dpf_causes_t causes;
  logic [63:0] region_counts;

  modport source(output valid, output tag, output word, output causes, output region_counts);
  modport sink(input valid, input tag, input word, input causes, input region_counts);
endinterface
