// Decoded live banks A and B of the calorimeter trigger
interface dpf_calo_cfg_if;
  import dpf_calo_pkg::*;

  dpf_calo_cfg_t [1:0] bank;

  modport source(output bank);
  modport sink(input bank);
endinterface
