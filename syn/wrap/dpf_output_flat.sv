// Flat-ported dpf_output for layout
module dpf_output_flat
  import dpf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic sorted_valid,
    input dpf_tag_t sorted_tag,
    input logic [N_OUT-1:0][63:0] sorted_word,
    input dpf_causes_t sorted_causes,
    input logic [63:0] sorted_region_counts,

    output logic out_valid,
    output logic out_first,
    output logic out_last,
    output logic [63:0] out_data,

    output logic stat_event_done,
    output dpf_tag_t stat_tag,
    output dpf_causes_t stat_causes
);

  dpf_sorted_if sorted ();
  dpf_stat_if stat ();

  assign sorted.valid = sorted_valid;
  assign sorted.tag = sorted_tag;
  assign sorted.causes = sorted_causes;
  assign sorted.region_counts = sorted_region_counts;
  for (genvar i = 0; i < N_OUT; i++) begin : gen_word
    assign sorted.word[i] = sorted_word[i];
  end

  assign stat_event_done = stat.event_done;
  assign stat_tag = stat.tag;
  assign stat_causes = stat.causes;

  dpf_output u_output (
      .clk(clk),
      .rst(rst),
      .sorted(sorted),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
      .stat(stat)
  );

endmodule
