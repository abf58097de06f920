// Aligned object lanes and event tag from the event builder
interface dpf_lane_if #(
    parameter int unsigned LINKS = 5
);
  import dpf_base_pkg::*;

  logic first;
  logic last;
  logic [5:0] index;
  logic [LINKS-1:0] valid;
  logic [LINKS-1:0][63:0] word;

  // Event tag
  logic [EVENT_ID_W-1:0] event_id;
  logic [BX_W-1:0] bx;
  logic bank;
  logic [EPOCH_W-1:0] epoch;
  logic id_learned;
  logic [3*LINKS-1:0] link_flags;
  logic timing_err;
  logic [COUNT_W-1:0] drops;
  // The slot's own majority ID is read by the companion blocks only
  /* verilator lint_off UNUSEDSIGNAL */
  logic major_valid;
  logic [EVENT_ID_W-1:0] major_id;
  /* verilator lint_on UNUSEDSIGNAL */

  modport source(
      output first,
      output last,
      output index,
      output valid,
      output word,
      output event_id,
      output bx,
      output bank,
      output epoch,
      output id_learned,
      output link_flags,
      output timing_err,
      output drops,
      output major_valid,
      output major_id
  );

  modport sink(
      input first,
      input last,
      input index,
      input valid,
      input word,
      input event_id,
      input bx,
      input bank,
      input epoch,
      input id_learned,
      input link_flags,
      input timing_err,
      input drops,
      input major_valid,
      input major_id
  );
endinterface
