// Concurrent forms of the formal properties that the bound checkers lack
module dpf_commit_progress_sva
  import dpf_pkg::*;
#(
    parameter int unsigned ORBIT_CYCLES = 3564 * BX_CYCLES
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,
    input logic inactive_idle,
    input dpf_commit_phase_e phase
);

  localparam int unsigned BUSY_W = $clog2(CFG_WORDS + ORBIT_CYCLES + 2);

  logic [BUSY_W-1:0] busy;

  always_ff @(posedge clk) begin
    if (rst_core || rst_apb || phase == COMMIT_IDLE || phase == COMMIT_DRAIN) busy <= '0;
    else busy <= busy + 1'b1;
  end

  a_drain_exit :
  assert property (@(posedge clk) disable iff (rst_core || rst_apb)
      phase == COMMIT_DRAIN && inactive_idle |=> phase == COMMIT_COPY);
  a_copy_to_decision :
  assert property (@(posedge clk) disable iff (rst_core || rst_apb) busy <= BUSY_W'(CFG_WORDS + ORBIT_CYCLES));

endmodule

module dpf_region_sorter_sva
  import dpf_pkg::*;
#(
    parameter int unsigned DEPTH = 24,
    parameter int unsigned INSERTS = 2
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input dpf_robj_t [INSERTS-1:0] insert_item,
    input dpf_robj_t entries[DEPTH],
    input logic [INSERTS-1:0] lost_home
);

  localparam int unsigned TALLY_W = $clog2(DEPTH + INSERTS + 1);

  logic [TALLY_W-1:0] home_count;
  logic [TALLY_W-1:0] home_in;
  logic [TALLY_W-1:0] home_lost;

  always_comb begin
    home_count = '0;
    home_in = '0;
    home_lost = '0;
    for (int j = 0; j < DEPTH; j++) home_count += TALLY_W'(entries[j].valid && entries[j].home);
    for (int i = 0; i < INSERTS; i++) begin
      home_in += TALLY_W'(insert_item[i].valid && insert_item[i].home);
      home_lost += TALLY_W'(lost_home[i]);
    end
  end

  // Every home object inserted is either stored or flagged as lost
  a_home_kept_or_lost :
  assert property (@(posedge clk) disable iff (rst || clear)
      !$past(rst || clear) |-> home_count == $past(home_count + home_in - home_lost));

endmodule

bind dpf_commit_engine dpf_commit_progress_sva u_commit_progress_sva (
    .clk(clk),
    .rst_core(rst_core),
    .rst_apb(rst_apb),
    .inactive_idle(inactive_idle),
    .phase(phase)
);

bind dpf_region_sorter dpf_region_sorter_sva #(
    .DEPTH  (DEPTH),
    .INSERTS(INSERTS)
) u_region_sorter_sva (
    .clk(clk),
    .rst(rst),
    .clear(clear),
    .insert_item(insert_item),
    .entries(entries),
    .lost_home(lost_home)
);
