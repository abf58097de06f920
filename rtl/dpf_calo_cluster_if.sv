// Cluster words of one finder in raster order, and the event's counts after its last word
interface dpf_calo_cluster_if;
  import dpf_calo_pkg::*;

  logic valid;
  logic [63:0] word;

  // One cycle per event, after the event's last word
  logic done;
  logic [CLUSTER_COUNT_W-1:0] count;
  logic [CLUSTER_COUNT_W-1:0] failed;

  modport source(output valid, output word, output done, output count, output failed);
  modport sink(input valid, input word, input done, input count, input failed);
endinterface
