// Region sorter checks
module dpf_region_sorter_chk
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

bind dpf_region_sorter dpf_region_sorter_chk #(
    .DEPTH  (DEPTH),
    .INSERTS(INSERTS)
) u_region_sorter_chk (
    .clk(clk),
    .rst(rst),
    .clear(clear),
    .insert_item(insert_item),
    .entries(entries),
    .lost_home(lost_home)
);
