// Per-event counts of the stub store, Hough array and readout, valid in the cycle of the strobe
interface dpf_tf_front_if;
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;

  // valid pulses at S + FRONT_STAT_CYCLE for every event
  logic valid;
  logic [COUNT_W-1:0] excess;
  logic [OVERFLOW_W-1:0] overflow;
  logic [N_LANES-1:0][CAND_W-1:0] candidates;
  logic [N_LANES-1:0][CAND_W-1:0] truncated;

  modport source(
      output valid,
      output excess,
      output overflow,
      output candidates,
      output truncated
  );

  modport sink(
      input valid,
      input excess,
      input overflow,
      input candidates,
      input truncated
  );
endinterface
