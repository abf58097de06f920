// Top-K insertion sorter for one object type of one region.
// The list is kept in descending order of the key {home, pT}, so home objects rank ahead of halo objects, and takes
// up to two new objects per cycle. Objects arrive in canonical order, so on an equal key a stored entry stays ahead
// of a new one, and insert 0 stays ahead of insert 1. Home objects pushed past the last entry are flagged on
// lost_home for the truncation count.
module dpf_region_sorter
  import dpf_pkg::*;
#(
    parameter int unsigned DEPTH   = 24,
    parameter int unsigned INSERTS = 2
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input dpf_robj_t [INSERTS-1:0] insert_item,
    output dpf_robj_t entries[DEPTH],
    output logic [INSERTS-1:0] lost_home
);

  localparam int unsigned KEY_W = PT_W + 1;

  // The valid bit is tested apart by every caller
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KEY_W-1:0] key_of(input dpf_robj_t item);
    return {item.home, item.obj.pt};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  dpf_robj_t high;
  dpf_robj_t low;
  logic [DEPTH-1:0] above_high;
  logic [DEPTH-1:0] above_low;
  dpf_robj_t next[DEPTH];

  // Order the new pair
  if (INSERTS == 1) begin : g_single
    assign high = insert_item[0];
    assign low  = '0;
  end else begin : g_pair
    logic swap;
    assign swap = insert_item[1].valid && (!insert_item[0].valid || key_of(insert_item[1]) > key_of(insert_item[0]));
    assign high = swap ? insert_item[1] : insert_item[0];
    assign low  = swap ? insert_item[0] : insert_item[1];
  end

  // Entries that stay ahead of each new object
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      above_high[j] = !high.valid || (entries[j].valid && key_of(entries[j]) >= key_of(high));
    end
    for (int j = 0; j < DEPTH; j++) begin
      above_low[j] = !low.valid || (entries[j].valid && key_of(entries[j]) >= key_of(low));
    end
  end

  // Merge the pair into the list
  for (genvar j = 0; j < DEPTH; j++) begin : g_slot
    if (j == 0) begin : g_head
      assign next[j] = above_high[j] ? entries[j] : high;
    end else if (j == 1) begin : g_second
      always_comb begin
        if (above_high[j]) next[j] = entries[j];
        else if (above_high[j-1]) next[j] = high;
        else if (above_low[j-1]) next[j] = entries[j-1];
        else next[j] = low;
      end
    end else begin : g_body
      always_comb begin
        if (above_high[j]) next[j] = entries[j];
        else if (above_high[j-1]) next[j] = high;
        else if (above_low[j-1]) next[j] = entries[j-1];
        else if (above_low[j-2]) next[j] = low;
        else next[j] = entries[j-2];
      end
    end
  end

  // Objects pushed past the last entry
  // These are the merge cases of the two slots below the list, where the stored entries are empty.
  always_comb begin
    lost_home = '0;
    if (!high.valid) begin
      lost_home[0] = 1'b0;
    end else if (above_high[DEPTH-1]) begin
      lost_home[0] = high.home;
    end else if (above_low[DEPTH-1]) begin
      lost_home[0] = entries[DEPTH-1].valid && entries[DEPTH-1].home;
    end else if (above_low[DEPTH-2]) begin
      lost_home[0] = low.home;
    end else begin
      lost_home[0] = entries[DEPTH-2].valid && entries[DEPTH-2].home;
    end
    if (INSERTS > 1) begin
      if (!high.valid || !low.valid) begin
        lost_home[INSERTS-1] = 1'b0;
      end else if (above_low[DEPTH-1]) begin
        lost_home[INSERTS-1] = low.home;
      end else begin
        lost_home[INSERTS-1] = entries[DEPTH-1].valid && entries[DEPTH-1].home;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < DEPTH; j++) begin
      if (rst || clear) begin
        entries[j].valid <= 1'b0;
      end else begin
        entries[j] <= next[j];
      end
    end
  end

endmodule
