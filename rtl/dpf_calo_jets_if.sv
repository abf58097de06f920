// Payload of the jet link: the sent jets in sorter order, then the HT and ET words, and the event's jet counts
interface dpf_calo_jets_if;
  import dpf_calo_pkg::*;

  logic valid;
  logic [63:0] word;

  // One cycle per event, after the ET word
  logic done;
  logic [JET_COUNT_W-1:0] found;
  logic [JET_COUNT_W-1:0] below;
  logic [JET_COUNT_W-1:0] sent;
  logic [JET_COUNT_W-1:0] truncated;

  modport source(output valid, output word, output done, output found, output below, output sent, output truncated);
  modport sink(input valid, input word, input done, input found, input below, input sent, input truncated);
endinterface
