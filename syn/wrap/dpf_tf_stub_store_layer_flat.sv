// One layer of dpf_tf_stub_store for layout
module dpf_tf_stub_store_layer_flat
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_STUBS = 16
) (
    input logic clk,

    input logic write_valid,
    input logic [STORE_BUFFER_W-1:0] write_buffer,
    input logic [STUB_ID_W-1:0] write_id,
    input dpf_tf_stub_t write_stub,

    input logic [STORE_BUFFER_W-1:0] fetch0_buffer,
    input logic [IDS_PER_CELL-1:0][STUB_ID_W-1:0] fetch0_id,
    output dpf_tf_stub_t [IDS_PER_CELL-1:0] fetch0_stub,

    input logic [STORE_BUFFER_W-1:0] fetch1_buffer,
    input logic [IDS_PER_CELL-1:0][STUB_ID_W-1:0] fetch1_id,
    output dpf_tf_stub_t [IDS_PER_CELL-1:0] fetch1_stub
);

  dpf_tf_fetch_if fetch0 ();
  dpf_tf_fetch_if fetch1 ();

  // The layers are identical and independent, so layer 0 stands for all six. The other layers are never written
  // and their read data is left open, which lets synthesis remove them.
  assign fetch0.buffer = fetch0_buffer;
  assign fetch0.id = {{((N_LAYERS - 1) * IDS_PER_CELL * STUB_ID_W) {1'b0}}, fetch0_id};
  assign fetch0_stub = fetch0.stub[0];

  assign fetch1.buffer = fetch1_buffer;
  assign fetch1.id = {{((N_LAYERS - 1) * IDS_PER_CELL * STUB_ID_W) {1'b0}}, fetch1_id};
  assign fetch1_stub = fetch1.stub[0];

  dpf_tf_stub_store #(
      .N_STUBS(N_STUBS)
  ) u_store (
      .clk(clk),
      .write_valid({{(N_LAYERS - 1) {1'b0}}, write_valid}),
      .write_buffer(write_buffer),
      .write_id(write_id),
      .write_stub({{(N_LAYERS - 1) {dpf_tf_stub_t'(0)}}, write_stub}),
      .fetch0(fetch0),
      .fetch1(fetch1)
  );

endmodule
