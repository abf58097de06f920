// Unit testbench of dpf_sort_merge
`timescale 1ns / 1ps

module tb_sort_merge
  import dpf_pkg::*;
#(
    parameter int unsigned SLOT_W = 6,
    parameter int unsigned N_LIST = N_OUT,
    parameter int unsigned N_IN   = N_REGION_CANDS
);

  localparam int MERGE_LAT = 3;
  localparam int MAX_REPORTS = 40;
  localparam int N_REGION_IDS = 1 << REGION_W;
  localparam int N_SLOTS = 1 << SLOT_W;
  localparam int MIN_DIRECTED = 20;

  typedef struct {
    dpf_cand_t cand;
    int region;
    int slot;
  } entry_t;

  typedef struct {
    int due;
    string name;
    dpf_cand_t [N_LIST-1:0] cand;
    logic [N_LIST-1:0][REGION_W-1:0] region;
  } snapshot_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic start = 1'b0;
  logic first = 1'b0;
  logic [REGION_W-1:0] in_region = '0;
  dpf_cand_t in_cand[N_IN];
  logic [SLOT_W-1:0] in_slot[N_IN];
  dpf_cand_t list_cand[N_LIST];
  logic [REGION_W-1:0] list_region[N_LIST];

  dpf_sort_merge #(
      .SLOT_W(SLOT_W),
      .N_LIST(N_LIST),
      .N_IN  (N_IN)
  ) u_merge (
      .clk(clk),
      .rst(rst),
      .start(start),
      .first(first),
      .in_region(in_region),
      .in_cand(in_cand),
      .in_slot(in_slot),
      .list_cand(list_cand),
      .list_region(list_region)
  );

  always #5 clk = ~clk;

  dpf_cand_t stim_cand[N_IN];
  logic [SLOT_W-1:0] stim_slot[N_IN];
  int stim_region;
  entry_t reference[$];
  snapshot_t pending[$];
  snapshot_t current;
  bit holding = 1'b0;
  string case_name = "reset";
  int cycle = 0;
  int sent = 0;
  int checked = 0;
  int passed = 0;
  int failed = 0;
  int watchdog_limit = 0;

  function automatic void fail(input string text);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  // Watchdog
  int clock_count = 0;
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (watchdog_limit > 0 && clock_count > watchdog_limit) begin
      $display("FAIL watchdog: no end after %0d cycles", clock_count);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_sort_merge hung");
    end
  end

  // Reference
  function automatic bit ahead(input entry_t a, input entry_t b);
    if (a.cand.pt != b.cand.pt) return a.cand.pt > b.cand.pt;
    if (a.region != b.region) return a.region < b.region;
    return a.slot < b.slot;
  endfunction

  // Insert every incoming entry into the list in key order, then cut it to N_LIST
  function automatic void merge_reference(input bit clear);
    entry_t entry;
    int place;
    if (clear) reference.delete();
    for (int i = 0; i < int'(N_IN); i++) begin
      if (!stim_cand[i].valid) continue;
      entry.cand = stim_cand[i];
      entry.region = stim_region;
      entry.slot = int'(stim_slot[i]);
      place = 0;
      while (place < reference.size() && ahead(reference[place], entry)) place++;
      reference.insert(place, entry);
    end
    while (reference.size() > int'(N_LIST)) void'(reference.pop_back());
  endfunction

  function automatic snapshot_t snapshot();
    snapshot_t result;
    result.due = 0;
    result.name = case_name;
    result.cand = '0;
    result.region = '0;
    foreach (reference[k]) begin
      result.cand[k]   = reference[k].cand;
      result.region[k] = REGION_W'(reference[k].region);
    end
    return result;
  endfunction

  // Stimulus
  function automatic dpf_cand_t junk_cand();
    return dpf_cand_t'($bits(dpf_cand_t)'({$urandom, $urandom}));
  endfunction

  function automatic logic [PT_W-1:0] random_pt(input int mode, input int low, input int high);
    case (mode)
      0: return PT_W'($urandom);
      1: return PT_W'($urandom_range(3));
      2: return PT_W'($urandom_range(63));
      3: return PT_W'($urandom_range(high, low));
      default: begin
        case ($urandom_range(
            3
        ))
          0: return '0;
          1: return PT_W'(1);
          2: return '1 - PT_W'(1);
          default: return '1;
        endcase
      end
    endcase
  endfunction

  // A ranked region of `count` entries with distinct slots, ordered as the ranking network leaves it
  function automatic void region_vector(input int region, input int count, input int mode, input int low,
                                        input int high);
    int slots[N_SLOTS];
    int swap;
    int other;
    int place;
    dpf_cand_t cand;
    stim_region = region;
    for (int i = 0; i < N_SLOTS; i++) slots[i] = i;
    for (int i = N_SLOTS - 1; i > 0; i--) begin
      other = $urandom_range(i);
      swap = slots[i];
      slots[i] = slots[other];
      slots[other] = swap;
    end
    foreach (stim_cand[i]) begin
      stim_cand[i] = '0;
      stim_slot[i] = '0;
    end

    // Insertion by pT, higher first, then lower slot
    for (int i = 0; i < count; i++) begin
      cand = junk_cand();
      cand.valid = 1'b1;
      cand.halo = 1'b0;
      cand.removed = 1'b0;
      cand.ctype = dpf_ctype_e'($urandom_range(5));
      cand.pt = random_pt(mode, low, high);
      place = i;
      while (place > 0 && (stim_cand[place-1].pt < cand.pt ||
                           (stim_cand[place-1].pt == cand.pt && int'(stim_slot[place-1]) > slots[i]))) begin
        stim_cand[place] = stim_cand[place-1];
        stim_slot[place] = stim_slot[place-1];
        place--;
      end
      stim_cand[place] = cand;
      stim_slot[place] = SLOT_W'(slots[i]);
    end
  endfunction

  function automatic void region_order(input bit ascending, inout int regions[N_REGION_IDS]);
    int swap;
    int other;
    for (int i = 0; i < N_REGION_IDS; i++) regions[i] = i;
    if (ascending) return;
    for (int i = N_REGION_IDS - 1; i > 0; i--) begin
      other = $urandom_range(i);
      swap = regions[i];
      regions[i] = regions[other];
      regions[other] = swap;
    end
  endfunction

  // One cycle: drive, then check at the falling edge. Outside a start every input is noise.
  task automatic tick(input bit merge, input bit clear, input bit reset);
    snapshot_t expected;
    @(posedge clk);
    #1;
    rst   = reset;
    start = merge;
    if (merge) begin
      first = clear;
      in_region = REGION_W'(stim_region);
      foreach (in_cand[i]) in_cand[i] = stim_cand[i];
      foreach (in_slot[i]) in_slot[i] = stim_slot[i];
      merge_reference(clear);
      expected = snapshot();
      expected.due = cycle + MERGE_LAT;
      pending.push_back(expected);
      sent++;
    end else begin
      first = 1'($urandom);
      in_region = REGION_W'($urandom);
      foreach (in_cand[i]) in_cand[i] = junk_cand();
      foreach (in_slot[i]) in_slot[i] = SLOT_W'($urandom);
    end
    @(negedge clk);
    if (!reset) check();

    // The list is only defined again once this merge is done
    if (merge) holding = 1'b0;
    cycle++;
  endtask

  // A merge, then the wait to the next start
  task automatic merge(input string name, input bit clear, input int spacing);
    case_name = name;
    tick(1'b1, clear, 1'b0);
    repeat (spacing - 1) tick(1'b0, 1'b0, 1'b0);
  endtask

  // Merges of distinct regions, the first one clearing the list
  task automatic event_merges(input string name, input int merges, input bit ascending, input int mode,
                              input int max_spacing);
    int regions[N_REGION_IDS];
    region_order(ascending, regions);
    for (int m = 0; m < merges; m++) begin
      case ($urandom_range(
          5
      ))
        0: region_vector(regions[m], 0, mode, 0, 0);
        1: region_vector(regions[m], N_IN, mode, 0, 0);
        default: region_vector(regions[m], $urandom_range(N_IN), mode, 0, 0);
      endcase
      merge($sformatf("%s, merge %0d region %0d", name, m, regions[m]), m == 0, $urandom_range(max_spacing, MERGE_LAT));
    end
  endtask

  // Check
  function automatic string cand_text(input dpf_cand_t cand);
    int eta = int'(cand.eta);
    int z0 = int'(cand.z0);
    return $sformatf(
        "valid %b halo %b removed %b nobj %0d pt %0d ctype %0d eta %0d phi %0d z0 %0d",
        cand.valid,
        cand.halo,
        cand.removed,
        cand.nobj,
        cand.pt,
        cand.ctype,
        eta,
        cand.phi,
        z0
    );
  endfunction

  function automatic string difference(input snapshot_t expected);
    for (int k = 0; k < int'(N_LIST); k++) begin
      if (list_cand[k] !== expected.cand[k] || list_region[k] !== expected.region[k])
        return $sformatf(
            "place %0d: expected region %0d %s, seen region %0d %s",
            k,
            expected.region[k],
            cand_text(
                expected.cand[k]
            ),
            list_region[k],
            cand_text(
                list_cand[k]
            )
        );
    end
    return "";
  endfunction

  function automatic void check();
    string text;
    if (pending.size() > 0 && pending[0].due < cycle) $fatal(1, "result of %s missed its cycle", pending[0].name);
    if (pending.size() > 0 && pending[0].due == cycle) begin
      current = pending.pop_front();
      holding = 1'b1;
      checked++;
      text = difference(current);
      if (text != "") fail($sformatf("%s: %s", current.name, text));
      else passed++;
    end else if (holding) begin
      text = difference(current);
      if (text != "") fail($sformatf("%s (held): %s", current.name, text));
      else passed++;
    end
  endfunction

  // Main sequence
  initial begin
    int seed;
    int events;
    int directed;
    int regions  [N_REGION_IDS];
    seed   = 1;
    events = 400;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("events=%d", events));
    void'($urandom(seed));
    watchdog_limit = 120 * events + 6000;
    foreach (in_cand[i]) in_cand[i] = '0;
    foreach (in_slot[i]) in_slot[i] = '0;
    $display("tb_sort_merge: SLOT_W %0d N_LIST %0d N_IN %0d seed %0d events %0d", SLOT_W, N_LIST, N_IN, seed, events);

    repeat (5) tick(1'b0, 1'b0, 1'b1);
    repeat (2) tick(1'b0, 1'b0, 1'b0);

    // First on a non-empty list
    region_order(1'b0, regions);
    for (int m = 0; m < 4; m++) begin
      region_vector(regions[m], N_IN, 0, 0, 0);
      merge("fill before first", m == 0, MERGE_LAT + 1);
    end
    region_vector(regions[4], N_IN / 2, 0, 0, 0);
    merge("first on a non-empty list", 1'b1, MERGE_LAT + 2);

    // Empty region
    region_vector(regions[5], 0, 0, 0, 0);
    merge("empty region", 1'b0, MERGE_LAT);
    merge("empty region, first", 1'b1, MERGE_LAT);
    region_vector(regions[6], 1, 0, 0, 0);
    merge("one entry", 1'b0, MERGE_LAT);

    // A region that beats the whole list
    for (int m = 0; m < 2 * int'(N_LIST / N_IN) + 1; m++) begin
      region_vector(m, N_IN, 3, 0, 100);
      merge("fill with low pT", m == 0, MERGE_LAT);
    end
    region_vector(15, N_IN, 3, 1000, 2000);
    merge("region beats the list", 1'b0, MERGE_LAT);
    region_vector(14, N_IN, 3, 0, 50);
    merge("region below a full list", 1'b0, MERGE_LAT);
    region_vector(13, N_IN, 4, 0, 0);
    merge("extreme pT", 1'b0, MERGE_LAT + 3);

    // Ties across regions and slots
    region_order(1'b0, regions);
    for (int m = 0; m < 2 * int'(N_LIST / N_IN) + 2; m++) begin
      region_vector(regions[m], N_IN, 3, 500, 500);
      merge("equal pT", m == 0, MERGE_LAT);
    end
    for (int m = 0; m < 8; m++) begin
      region_vector(regions[m], $urandom_range(N_IN), 1, 0, 0);
      merge("pT ties, regions shuffled", m == 0, MERGE_LAT);
    end
    for (int m = 0; m < 8; m++) begin
      region_vector(N_REGION_IDS - 1 - m, $urandom_range(N_IN), 3, 10, 12);
      merge("pT ties, regions descending", m == 0, MERGE_LAT);
    end
    for (int m = 0; m < 8; m++) begin
      region_vector(m, N_IN, 3, 10, 12);
      merge("pT ties, regions ascending", m == 0, MERGE_LAT);
    end

    // Back to back at the minimum spacing
    event_merges("back to back", N_REGION_IDS, 1'b1, 0, MERGE_LAT);
    event_merges("back to back, dense pT", N_REGION_IDS, 1'b0, 1, MERGE_LAT);
    repeat (4) tick(1'b0, 1'b0, 1'b0);
    directed = checked;
    if (directed < MIN_DIRECTED) $fatal(1, "only %0d directed merges", directed);

    // Random events
    for (int e = 0; e < events; e++)
    event_merges($sformatf("event %0d", e), $urandom_range(1, 12), $urandom_range(1) == 0, $urandom_range(4),
                 MERGE_LAT + $urandom_range(3));
    repeat (MERGE_LAT + 3) tick(1'b0, 1'b0, 1'b0);

    if (pending.size() != 0) fail($sformatf("%0d merges never checked", pending.size()));
    if (checked != sent || checked < directed + events)
      fail($sformatf("%0d merges checked of %0d sent, at least %0d expected", checked, sent, directed + events));
    $display("%0d merges checked (%0d directed, %0d random in %0d events), %0d cycles", checked, directed,
             checked - directed, events, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sort_merge failed");
    $finish;
  end

endmodule
