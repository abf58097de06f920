// Link word player
module dpf_link_bfm #(
    parameter int N_LINKS = 5
) (
    output logic [N_LINKS-1:0] link_valid,
    output logic [N_LINKS-1:0] link_eoe,
    output logic [N_LINKS-1:0][63:0] link_data
);

  typedef struct {
    int cycle;
    int link;
    bit eoe;
    logic [63:0] word;
  } link_word_t;

  link_word_t words[$];
  int next_word = 0;
  int last_cycle = -1;
  logic [N_LINKS-1:0] cycle_links;

  // Load one L line, returns an error text or ""
  function automatic string add(input int cycle, input int link, input bit eoe, input logic [63:0] word);
    link_word_t entry;
    if (link < 0 || link >= N_LINKS) return $sformatf("link %0d does not exist", link);
    if (cycle != last_cycle) cycle_links = '0;
    if (cycle_links[link]) return $sformatf("link %0d named twice in cycle %0d", link, cycle);
    cycle_links[link] = 1'b1;
    last_cycle = cycle;
    entry.cycle = cycle;
    entry.link = link;
    entry.eoe = eoe;
    entry.word = word;
    words.push_back(entry);
    return "";
  endfunction

  // Links not named in a cycle are idle with zero data
  function automatic void drive(input int cycle);
    link_valid = '0;
    link_eoe = '0;
    link_data = '0;
    while (next_word < words.size() && words[next_word].cycle <= cycle) begin
      if (words[next_word].cycle == cycle) begin
        link_valid[words[next_word].link] = 1'b1;
        link_eoe[words[next_word].link] = words[next_word].eoe;
        link_data[words[next_word].link] = words[next_word].word;
      end
      next_word++;
    end
  endfunction

endmodule
