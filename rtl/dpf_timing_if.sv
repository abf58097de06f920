// Slot schedule from dpf_timing
interface dpf_timing_if;
  import dpf_base_pkg::*;

  logic locked;
  logic running;
  logic slot_start;
  logic [6:0] slot_cycle;
  logic [BX_W-1:0] slot_bx;
  logic [EVENT_ID_W-1:0] slot_count;
  logic slot_bank;
  logic [EPOCH_W-1:0] slot_epoch;
  logic orbit_pre;
  logic marker_err;

  modport source(
      output locked,
      output running,
      output slot_start,
      output slot_cycle,
      output slot_bx,
      output slot_count,
      output slot_bank,
      output slot_epoch,
      output orbit_pre,
      output marker_err
  );

  modport sink(
      input locked,
      input running,
      input slot_start,
      input slot_cycle,
      input slot_bx,
      input slot_count,
      input slot_bank,
      input slot_epoch,
      input orbit_pre,
      input marker_err
  );
endinterface
