// Hough candidates of one readout lane, one per cycle
interface dpf_tf_cand_if;
  import dpf_tf_pkg::*;

  // start pulses at S + READOUT_START for every event, and candidates follow from that cycle without a gap
  logic start;
  logic valid;
  logic [CAND_COLUMN_W-1:0] column;
  logic [CAND_ROW_W-1:0] row;
  dpf_tf_cell_t [N_LAYERS-1:0] cells;
  logic [STORE_BUFFER_W-1:0] store_buffer;
  logic bank;

  modport source(
      output start,
      output valid,
      output column,
      output row,
      output cells,
      output store_buffer,
      output bank
  );

  modport sink(
      input start,
      input valid,
      input column,
      input row,
      input cells,
      input store_buffer,
      input bank
  );
endinterface
