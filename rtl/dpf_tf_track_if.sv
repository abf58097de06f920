// Fitted candidates of one lane with their outcome, FIT_LAT cycles behind the readout
interface dpf_tf_track_if;
  // start pulses at S + READOUT_START + FIT_LAT for every event
  logic start;
  logic valid;
  logic kept;
  logic rejected;
  logic duplicate;
  logic [63:0] word;

  modport source(
      output start,
      output valid,
      output kept,
      output rejected,
      output duplicate,
      output word
  );

  modport sink(
      input start,
      input valid,
      input kept,
      input rejected,
      input duplicate,
      input word
  );
endinterface
