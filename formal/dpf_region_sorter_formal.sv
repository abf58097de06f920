// Formal wrapper of dpf_region_sorter
module dpf_region_sorter_formal
  import dpf_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PT_BITS = 3
) (
    input logic clk,
    input logic rst,
    input logic clear,
    input logic [1:0] in_valid,
    input logic [1:0] in_home,
    input logic [1:0][PT_BITS-1:0] in_pt,
    input logic [1:0] track
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 3);

  dpf_robj_t [1:0] insert_item;
  dpf_robj_t entries[DEPTH];
  logic [1:0] lost_home;
  logic started;

  // Only pT, valid, home and the tracking mark (quality bit 0) matter
  for (genvar i = 0; i < 2; i++) begin : g_insert
    always_comb begin
      insert_item[i] = '0;
      insert_item[i].valid = in_valid[i];
      insert_item[i].home = in_home[i];
      insert_item[i].obj.pt = PT_W'(in_pt[i]);
      insert_item[i].obj.qual = QUAL_W'(track[i]);
    end
  end

  dpf_region_sorter #(
      .DEPTH  (DEPTH),
      .INSERTS(2)
  ) dut (
      .clk(clk),
      .rst(rst),
      .clear(clear),
      .insert_item(insert_item),
      .entries(entries),
      .lost_home(lost_home)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // List summary
  logic [COUNT_W-1:0] valid_count;
  logic [COUNT_W-1:0] home_count;
  logic [COUNT_W-1:0] marked_count;
  logic marked_present;
  logic sorted;
  logic [COUNT_W-1:0] marked_place;

  // Home objects rank ahead of halo objects, then pT decides
  function automatic logic [PT_W:0] key(input logic home, input logic [PT_W-1:0] pt);
    return {home, pt};
  endfunction

  always_comb begin
    valid_count = '0;
    home_count = '0;
    marked_count = '0;
    marked_place = '0;
    sorted = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      valid_count += COUNT_W'(entries[j].valid);
      home_count += COUNT_W'(entries[j].valid && entries[j].home);
      marked_count += COUNT_W'(entries[j].valid && entries[j].obj.qual[0]);
      if (entries[j].valid && entries[j].obj.qual[0]) marked_place = COUNT_W'(j);
      if (j > 0 && entries[j].valid && !(entries[j-1].valid && key(entries[j-1].home, entries[j-1].obj.pt) >=
                                         key(entries[j].home, entries[j].obj.pt)))
        sorted = 1'b0;
    end
    marked_present = marked_count != '0;
  end

  // Environment
  // At most one object is marked between clears, and the list is cleared after a reset as the regionizer does.
  logic tracking;
  logic tracked;
  logic [PT_W:0] tracked_key;
  logic [1:0][PT_W:0] in_key;

  always_comb begin
    for (int i = 0; i < 2; i++) in_key[i] = key(in_home[i], PT_W'(in_pt[i]));
  end

  always_comb begin
    if (!started) assume (rst);
    assume (!(track[0] && track[1]));
    if (tracked) assume (track == '0);
    for (int i = 0; i < 2; i++) begin
      if (!in_valid[i]) assume (!track[i]);
    end
  end

  // Reference
  // Objects beat the marked one when they are stored ahead of it, which is any earlier object of an equal or higher
  // key, a later one of a strictly higher key, and insert 0 against insert 1 on an equal key. The count saturates at
  // DEPTH.
  logic [COUNT_W-1:0] inserted;
  logic [COUNT_W-1:0] beaters;
  logic [COUNT_W-1:0] expected_home;
  logic check_home;

  function automatic logic [COUNT_W-1:0] grow(input logic [COUNT_W-1:0] count, input logic [COUNT_W-1:0] step);
    return (count + step > COUNT_W'(DEPTH)) ? COUNT_W'(DEPTH) : count + step;
  endfunction

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] ahead;
    if (rst || clear) begin
      inserted <= '0;
      tracked <= 1'b0;
      tracking <= 1'b0;
      beaters <= '0;
      check_home <= 1'b0;
    end else begin
      inserted <= grow(inserted, COUNT_W'(in_valid[0]) + COUNT_W'(in_valid[1]));
      check_home <= 1'b1;
      expected_home <= home_count + COUNT_W'(in_valid[0] && in_home[0]) + COUNT_W'(in_valid[1] && in_home[1]) -
          COUNT_W'(lost_home[0]) - COUNT_W'(lost_home[1]);
      if (track != '0) begin
        tracked <= 1'b1;
        tracking <= 1'b1;
        tracked_key <= track[0] ? in_key[0] : in_key[1];
        ahead = '0;
        for (int j = 0; j < DEPTH; j++) begin
          ahead += COUNT_W'(entries[j].valid &&
                            key(entries[j].home, entries[j].obj.pt) >= (track[0] ? in_key[0] : in_key[1]));
        end
        if (track[0]) ahead += COUNT_W'(in_valid[1] && in_key[1] > in_key[0]);
        else ahead += COUNT_W'(in_valid[0] && in_key[0] >= in_key[1]);
        beaters <= grow('0, ahead);
      end else if (tracking) begin
        beaters <= grow(beaters, COUNT_W'(in_valid[0] && in_key[0] > tracked_key) +
                        COUNT_W'(in_valid[1] && in_key[1] > tracked_key));
      end
    end
  end

  // Properties
  always_comb begin
    if (started && !rst) begin
      assert (sorted);
      assert (valid_count == inserted);
      assert (marked_count <= COUNT_W'(1));
      assert (marked_present == (tracking && beaters < COUNT_W'(DEPTH)));
      if (marked_present) assert (marked_place == beaters);
      if (check_home) assert (home_count == expected_home);
    end
  end

endmodule
