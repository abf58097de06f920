// Flat-ported dpf_tf_stub_store for synthesis
module dpf_tf_stub_store_flat
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_STUBS = 64
) (
    input logic clk,

    input logic [N_LAYERS-1:0] write_valid,
    input logic [STORE_BUFFER_W-1:0] write_buffer,
    input logic [STUB_ID_W-1:0] write_id,
    input dpf_tf_stub_t [N_LAYERS-1:0] write_stub,

    input logic [STORE_BUFFER_W-1:0] fetch0_buffer,
    input logic [N_LAYERS-1:0][IDS_PER_CELL-1:0][STUB_ID_W-1:0] fetch0_id,
    output dpf_tf_stub_t [N_LAYERS-1:0][IDS_PER_CELL-1:0] fetch0_stub,

    input logic [STORE_BUFFER_W-1:0] fetch1_buffer,
    input logic [N_LAYERS-1:0][IDS_PER_CELL-1:0][STUB_ID_W-1:0] fetch1_id,
    output dpf_tf_stub_t [N_LAYERS-1:0][IDS_PER_CELL-1:0] fetch1_stub
);

  dpf_tf_fetch_if fetch0 ();
  dpf_tf_fetch_if fetch1 ();

  assign fetch0.buffer = fetch0_buffer;
  assign fetch0.id = fetch0_id;
  assign fetch0_stub = fetch0.stub;

  assign fetch1.buffer = fetch1_buffer;
  assign fetch1.id = fetch1_id;
  assign fetch1_stub = fetch1.stub;

  dpf_tf_stub_store #(
      .N_STUBS(N_STUBS)
  ) u_store (
      .clk(clk),
      .write_valid(write_valid),
      .write_buffer(write_buffer),
      .write_id(write_id),
      .write_stub(write_stub),
      .fetch0(fetch0),
      .fetch1(fetch1)
  );

endmodule
