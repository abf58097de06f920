// Stub fetch by ID from the stub store, data in the cycle after the request
interface dpf_tf_fetch_if;
  import dpf_tf_pkg::*;

  logic [STORE_BUFFER_W-1:0] buffer;
  logic [N_LAYERS-1:0][IDS_PER_CELL-1:0][STUB_ID_W-1:0] id;
  dpf_tf_stub_t [N_LAYERS-1:0][IDS_PER_CELL-1:0] stub;

  modport requester(
      output buffer,
      output id,
      input stub
  );

  modport store(
      input buffer,
      input id,
      output stub
  );
endinterface
