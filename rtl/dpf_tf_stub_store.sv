// Stub store: three event buffers of N_LAYERS x N_STUBS stubs in flops.
// An event's kept stubs are written in ID order into the buffer chosen by the front, one per layer per cycle.
// Each fit lane reads two stubs per layer per cycle by buffer and ID, with the data registered.
module dpf_tf_stub_store
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_STUBS = 64
) (
    input logic clk,

    input logic [N_LAYERS-1:0] write_valid,
    input logic [STORE_BUFFER_W-1:0] write_buffer,
    input logic [STUB_ID_W-1:0] write_id,
    input dpf_tf_stub_t [N_LAYERS-1:0] write_stub,

    dpf_tf_fetch_if.store fetch0,
    dpf_tf_fetch_if.store fetch1
);

  // Packed, so that synthesis keeps the stubs as flops rather than inferring a memory
  dpf_tf_stub_t [STORE_BUFFERS-1:0][N_LAYERS-1:0][N_STUBS-1:0] stub_q;

  localparam int unsigned ID_INDEX_W = $clog2(N_STUBS);

  // Requests past the last buffer or ID read as zero, so no index leaves the array
  function automatic dpf_tf_stub_t read_stub(input logic [STORE_BUFFER_W-1:0] buffer, input logic [2:0] layer,
                                             input logic [STUB_ID_W-1:0] id);
    if (32'(buffer) >= STORE_BUFFERS || 32'(id) >= N_STUBS) begin
      return '0;
    end
    return stub_q[buffer][layer][id[ID_INDEX_W-1:0]];
  endfunction

  // Write
  for (genvar l = 0; l < N_LAYERS; l++) begin : g_layer
    for (genvar b = 0; b < STORE_BUFFERS; b++) begin : g_buffer
      for (genvar i = 0; i < N_STUBS; i++) begin : g_stub
        always_ff @(posedge clk) begin
          if (write_valid[l] && write_buffer == STORE_BUFFER_W'(b) && write_id == STUB_ID_W'(i)) begin
            stub_q[b][l][i] <= write_stub[l];
          end
        end
      end
    end
  end

  // Reads, one multiplexer per port, layer and ID
  logic [STORE_BUFFER_W-1:0] read_buffer[2];
  logic [N_LAYERS-1:0][IDS_PER_CELL-1:0][STUB_ID_W-1:0] read_id[2];
  dpf_tf_stub_t read_q[2][N_LAYERS][IDS_PER_CELL];

  assign read_buffer[0] = fetch0.buffer;
  assign read_buffer[1] = fetch1.buffer;
  assign read_id[0] = fetch0.id;
  assign read_id[1] = fetch1.id;

  for (genvar p = 0; p < 2; p++) begin : g_port
    for (genvar l = 0; l < N_LAYERS; l++) begin : g_layer
      for (genvar k = 0; k < IDS_PER_CELL; k++) begin : g_id
        always_ff @(posedge clk) begin
          read_q[p][l][k] <= read_stub(read_buffer[p], 3'(l), read_id[p][l][k]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
      for (int unsigned k = 0; k < IDS_PER_CELL; k++) begin
        fetch0.stub[l][k] = read_q[0][l][k];
        fetch1.stub[l][k] = read_q[1][l][k];
      end
    end
  end

endmodule
