// Vertex assertions
module dpf_vertex_chk
  import dpf_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic lanes_last,
    input logic vertex_valid,
    input logic vertex_empty,
    input logic signed [Z0_W-1:0] vertex_z0,
    input logic [EVENT_ID_W-1:0] vertex_event_id
);

  logic [Z0_W+EVENT_ID_W:0] vertex_value;

  assign vertex_value = {vertex_z0, vertex_empty, vertex_event_id};

  a_schedule :
  assert property (@(posedge clk) disable iff (rst) lanes_last |-> ##VERTEX_READY vertex_valid);
  a_once_per_slot :
  assert property (@(posedge clk) disable iff (rst) vertex_valid |=> !vertex_valid [* SLOT_CYCLES - 1]);
  a_hold :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && !vertex_valid |-> $stable(vertex_value));

  // A window centre is always a multiple of 8 counts
  a_z0_grid :
  assert property (@(posedge clk) disable iff (rst) vertex_z0[2:0] == 3'b000);
  a_empty_z0 :
  assert property (@(posedge clk) disable iff (rst) vertex_empty |-> vertex_z0 == '0);

endmodule

bind dpf_vertex dpf_vertex_chk u_vertex_chk (
    .clk(clk),
    .rst(rst),
    .lanes_last(lanes.last),
    .vertex_valid(vertex.valid),
    .vertex_empty(vertex.empty),
    .vertex_z0(vertex.z0),
    .vertex_event_id(vertex.event_id)
);
