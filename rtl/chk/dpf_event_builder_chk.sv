// Assertions on framing, deskew and event ID learning of dpf_event_builder
module dpf_event_builder_chk
  import dpf_base_pkg::*;
#(
    parameter int unsigned LINKS = 5,
    parameter int unsigned FIFO_DEPTH = LINK_WINDOW + 1,
    parameter int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst,

    input logic running,
    input logic slot_start,
    input logic [6:0] slot_cycle,
    input logic parity,

    input logic [LINKS-1:0] push,
    input logic [LINKS-1:0] push_parity,
    input logic [LINKS-1:0][5:0] push_index,
    input logic [LINKS-1:0] drop,
    input logic [LINKS-1:0] drop_parity,

    input logic [LINKS-1:0] fifo_pop,
    input logic [LINKS-1:0] fifo_valid,
    input logic [LINKS-1:0][70:0] fifo_head,
    input logic [LINKS-1:0][FIFO_COUNT_W-1:0] fifo_count,

    input logic active,
    input logic event_parity,
    input logic first,
    input logic last,
    input logic [5:0] index,
    input logic [LINKS-1:0] valid,

    input logic decide,
    input logic relearn,
    input logic learned,
    input logic [EVENT_ID_W-1:0] expected_id,
    input logic [1:0][COUNT_W-1:0] drops
);

  localparam logic [6:0] LATE_DEADLINE = 7'(DEADLINE - SLOT_CYCLES);
  localparam int unsigned MAX_DROPS = LINKS * (DEADLINE + 1);

  // FIFO entries are {parity, index, word}
  logic [LINKS-1:0] head_parity;
  logic [LINKS-1:0][5:0] head_index;

  for (genvar l = 0; l < LINKS; l++) begin : gen_head
    assign head_parity[l] = fifo_head[l][70];
    assign head_index[l]  = fifo_head[l][69:64];
  end

  // Aligned readout sequence
  a_first_cycle :
  assert property (@(posedge clk) disable iff (rst) first |-> slot_cycle == 7'(ALIGN_START) && index == '0);
  a_first_to_last :
  assert property (@(posedge clk) disable iff (rst) first |-> ##(MAX_LINK_OBJ-1) last);
  a_last_index :
  assert property (@(posedge clk) disable iff (rst) last |-> index == 6'(MAX_LINK_OBJ - 1) && active);
  a_last_cycle :
  assert property (@(posedge clk) disable iff (rst) last |-> slot_cycle == 7'(DEADLINE + 1 - SLOT_CYCLES));
  a_index_step :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && active && !first |-> index == $past(index) + 1'b1);
  a_valid_in_sequence :
  assert property (@(posedge clk) disable iff (rst) valid != '0 |-> active);
  a_start_spacing :
  assert property (@(posedge clk) disable iff (rst) first |=> !first [* SLOT_CYCLES - 1] ##1 first);

  for (genvar l = 0; l < LINKS; l++) begin : gen_link
    // FIFO bounds
    a_no_overflow :
    assert property (@(posedge clk) disable iff (rst) fifo_count[l] <= FIFO_COUNT_W'(LINK_WINDOW));
    a_no_underflow :
    assert property (@(posedge clk) disable iff (rst) fifo_pop[l] |-> fifo_valid[l]);
    // A push in a reset cycle is dropped by the reset, so the step is checked only after a cycle out of reset
    a_count_step :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> fifo_count[l] == $past(
        fifo_count[l]
    ) + FIFO_COUNT_W'($past(
        push[l]
    )) - FIFO_COUNT_W'($past(
        fifo_pop[l]
    )));

    // Objects of an event come in index order and leave in index order
    a_push_first :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) && push[l] && !$past(
        push[l]
    ) |-> push_index[l] == '0);
    a_push_next :
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) && push[l] && $past(
        push[l]
    ) |-> push_index[l] == $past(
        push_index[l]
    ) + 1'b1 && push_parity[l] == $past(
        push_parity[l]
    ));
    a_head_in_order :
    assert property (@(posedge clk) disable iff (rst) active && fifo_valid[l] && head_parity[l] == event_parity |->
                     head_index[l] == index);
    a_push_before_pop :
    assert property (@(posedge clk) disable iff (rst) active && push[l] && push_parity[l] == event_parity |->
                     push_index[l] > index);

    // Frames never outlive their deadline
    a_push_by_deadline :
    assert property (@(posedge clk) disable iff (rst) push[l] && push_parity[l] != parity |->
                     slot_cycle <= LATE_DEADLINE);
    a_drop_by_deadline :
    assert property (@(posedge clk) disable iff (rst) drop[l] && drop_parity[l] != parity |->
                     slot_cycle <= LATE_DEADLINE);
    a_push_when_running :
    assert property (@(posedge clk) disable iff (rst) push[l] || drop[l] |-> running);
  end

  // Event ID learning
  a_learned_holds :
  assert property (@(posedge clk) disable iff (rst) learned |=> learned);
  a_learn_only_on_decide :
  assert property (@(posedge clk) disable iff (rst) !decide |=> $stable(learned) && $stable(expected_id));
  a_expected_step :
  assert property (@(posedge clk) disable iff (rst) decide && learned && !relearn |=> expected_id == $past(
      expected_id
  ) + 1'b1);
  a_relearn_when_learned :
  assert property (@(posedge clk) disable iff (rst) relearn |-> learned && decide);
  a_decide_cycle :
  assert property (@(posedge clk) disable iff (rst) decide |-> slot_cycle == 7'(LINK_WINDOW + 2));

  // Drop counts stay far from wrapping
  a_drops_bound :
  assert property (@(posedge clk) disable iff (rst) drops[0] <= COUNT_W'(MAX_DROPS) && drops[1] <= COUNT_W'(MAX_DROPS));
  a_drops_cleared :
  assert property (@(posedge clk) disable iff (rst) slot_start |=> drops[$past(parity)] <= COUNT_W'(LINKS));

endmodule

bind dpf_event_builder dpf_event_builder_chk #(
    .LINKS(LINKS)
) u_event_builder_chk (
    .clk(clk),
    .rst(rst),
    .running(tim.running),
    .slot_start(tim.slot_start),
    .slot_cycle(tim.slot_cycle),
    .parity(parity),
    .push(rx_push),
    .push_parity(rx_push_parity),
    .push_index(rx_push_index),
    .drop(rx_drop),
    .drop_parity(rx_drop_parity),
    .fifo_pop(fifo_pop),
    .fifo_valid(fifo_valid),
    .fifo_head(fifo_head),
    .fifo_count(fifo_count),
    .active(active_q),
    .event_parity(event_parity_q),
    .first(lanes.first),
    .last(lanes.last),
    .index(lanes.index),
    .valid(lanes.valid),
    .decide(decide_q),
    .relearn(relearn),
    .learned(learned_q),
    .expected_id(expected_q),
    .drops(drops_q)
);
