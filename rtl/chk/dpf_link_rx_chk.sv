// Assertions on the header window bookkeeping of dpf_link_rx
module dpf_link_rx_chk (
    input logic clk,
    input logic rst,
    input logic running,
    input logic header_seen,
    input logic header_taken,
    input logic header_ok
);

  // Window bookkeeping only holds headers seen while slots run
  a_header_seen_running :
  assert property (@(posedge clk) disable iff (rst) header_seen |-> running);
  a_header_taken_seen :
  assert property (@(posedge clk) disable iff (rst) header_taken |-> header_seen);
  a_header_ok_running :
  assert property (@(posedge clk) disable iff (rst) header_ok |-> running);

endmodule

bind dpf_link_rx dpf_link_rx_chk u_link_rx_chk (
    .clk(clk),
    .rst(rst),
    .running(tim.running),
    .header_seen(header_seen_q),
    .header_taken(header_taken_q),
    .header_ok(header_ok_q)
);
