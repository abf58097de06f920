// Live configuration banks and the active selection
interface dpf_cfg_if;
  import dpf_pkg::*;

  dpf_cfg_t bank[2];
  logic active_bank;
  logic [EPOCH_W-1:0] epoch;

  modport source(output bank, output active_bank, output epoch);
  modport sink(input bank, input active_bank, input epoch);
endinterface
