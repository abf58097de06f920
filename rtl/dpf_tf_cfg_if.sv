// Live configuration banks of the track finder
interface dpf_tf_cfg_if;
  import dpf_tf_pkg::*;

  dpf_tf_cfg_t bank[2];

  modport source(
      output bank
  );

  modport sink(
      input bank
  );
endinterface
