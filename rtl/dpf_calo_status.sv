// Event status of the calorimeter trigger.
// Each event's tag is taken from the lanes at S + 17 and its link errors and drops at S + 80, into a small table
// written and read in event order. The frame start at S + OUT_DELAY - 1 comes from the slot counter alone, so a
// late or missing result cannot move a header. The tower, cluster and jet counts wait in one queue per source and
// are read at the frame start, and the status leaves one cycle later with the headers.
module dpf_calo_status
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned OUT_DELAY = OUT_DELAY_DEFAULT
) (
    input logic clk,
    input logic rst,

    dpf_timing_if.sink tim,
    dpf_lane_if.sink lanes,
    dpf_calo_row_if.sink rows,
    dpf_calo_cluster_if.sink em,
    dpf_calo_cluster_if.sink had,
    dpf_calo_jets_if.sink jets,

    output logic frame_start,
    output logic [63:0] frame_header,

    output logic status_valid,
    output dpf_calo_status_t status,
    output logic event_bank
);

  // Events between the tag and the frame start: at most four at OUT_DELAY 240
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned PTR_W = $clog2(ENTRIES);

  // The frame start is decided two cycles before the header, in cycle READY_CYCLE of the slot that started
  // READY_SLOTS slots after the event's own
  localparam int unsigned READY_AT = OUT_DELAY - 2;
  localparam int unsigned READY_SLOTS = READY_AT / SLOT_CYCLES;
  localparam int unsigned READY_CYCLE = READY_AT % SLOT_CYCLES;
  localparam int unsigned STARTS_NEEDED = (READY_CYCLE == 0) ? READY_SLOTS : READY_SLOTS + 1;
  localparam int unsigned STARTS_W = $clog2(STARTS_NEEDED + 1);

  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BX_W-1:0] bx;
    logic [EPOCH_W-1:0] epoch;
    logic id_learned;
    logic bank;
  } tag_t;

  typedef struct packed {
    logic [CALO_LINK_FLAGS_W-1:0] link_flags;
    logic timing_err;
    logic [COUNT_W-1:0] drops;
  } errors_t;

  typedef struct packed {
    logic [TOWER_COUNT_W-1:0] masked;
    logic [TOWER_COUNT_W-1:0] saturated;
  } tower_counts_t;

  typedef struct packed {
    logic [CLUSTER_COUNT_W-1:0] sent;
    logic [CLUSTER_COUNT_W-1:0] failed;
  } em_counts_t;

  typedef struct packed {
    logic [JET_COUNT_W-1:0] found;
    logic [JET_COUNT_W-1:0] below;
    logic [JET_COUNT_W-1:0] sent;
    logic [JET_COUNT_W-1:0] truncated;
  } jet_counts_t;

  // Frame schedule
  logic [STARTS_W-1:0] starts_q;
  logic ready;

  assign ready = (tim.slot_cycle == 7'(READY_CYCLE)) && (starts_q >= STARTS_W'(STARTS_NEEDED));

  always_ff @(posedge clk) begin
    if (rst) begin
      starts_q <= '0;
    end else if (tim.slot_start && starts_q != STARTS_W'(STARTS_NEEDED)) begin
      starts_q <= starts_q + 1'b1;
    end
  end

  // Event tag table
  tag_t [ENTRIES-1:0] tag_q;
  errors_t [ENTRIES-1:0] errors_q;
  logic [PTR_W-1:0] tag_ptr_q;
  logic [PTR_W-1:0] errors_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  tag_t tag_in;

  always_comb begin
    tag_in.event_id = lanes.id_learned ? lanes.event_id : (lanes.major_valid ? lanes.major_id : '0);
    tag_in.bx = lanes.bx;
    tag_in.epoch = lanes.epoch;
    tag_in.id_learned = lanes.id_learned;
    tag_in.bank = lanes.bank;
  end

  always_ff @(posedge clk) begin
    if (lanes.first) begin
      tag_q[tag_ptr_q] <= tag_in;
    end
    if (lanes.last) begin
      errors_q[errors_ptr_q] <= '{link_flags: lanes.link_flags, timing_err: lanes.timing_err, drops: lanes.drops};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_ptr_q <= '0;
      errors_ptr_q <= '0;
      read_ptr_q <= '0;
    end else begin
      if (lanes.first) tag_ptr_q <= tag_ptr_q + 1'b1;
      if (lanes.last) errors_ptr_q <= errors_ptr_q + 1'b1;
      if (ready) read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  // Count queues, one entry per event and source
  tower_counts_t [ENTRIES-1:0] tower_q;
  em_counts_t [ENTRIES-1:0] em_q;
  logic [ENTRIES-1:0][CLUSTER_COUNT_W-1:0] had_q;
  jet_counts_t [ENTRIES-1:0] jet_q;
  logic [PTR_W-1:0] tower_ptr_q;
  logic [PTR_W-1:0] em_ptr_q;
  logic [PTR_W-1:0] had_ptr_q;
  logic [PTR_W-1:0] jet_ptr_q;
  logic [PTR_W-1:0] pop_ptr_q;

  always_ff @(posedge clk) begin
    if (rows.counts_valid) begin
      tower_q[tower_ptr_q] <= '{masked: rows.masked, saturated: rows.saturated};
    end
    if (em.done) begin
      em_q[em_ptr_q] <= '{sent: em.count, failed: em.failed};
    end
    if (had.done) begin
      had_q[had_ptr_q] <= had.count;
    end
    if (jets.done) begin
      jet_q[jet_ptr_q] <= '{found: jets.found, below: jets.below, sent: jets.sent, truncated: jets.truncated};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tower_ptr_q <= '0;
      em_ptr_q <= '0;
      had_ptr_q <= '0;
      jet_ptr_q <= '0;
      pop_ptr_q <= '0;
    end else begin
      if (rows.counts_valid) tower_ptr_q <= tower_ptr_q + 1'b1;
      if (em.done) em_ptr_q <= em_ptr_q + 1'b1;
      if (had.done) had_ptr_q <= had_ptr_q + 1'b1;
      if (jets.done) jet_ptr_q <= jet_ptr_q + 1'b1;
      if (frame_start) pop_ptr_q <= pop_ptr_q + 1'b1;
    end
  end

  // Frame header, S + OUT_DELAY - 1
  tag_t tag;
  errors_t errors;
  logic [2:0] flags_any;
  logic [63:0] header;

  assign tag = tag_q[read_ptr_q];
  assign errors = errors_q[read_ptr_q];

  always_comb begin
    flags_any = '0;
    for (int unsigned l = 0; l < CALO_LINKS; l++) begin
      flags_any = flags_any | errors.link_flags[3*l+:3];
    end
  end

  always_comb begin
    header = '0;
    header[OH_EPOCH_LSB+:EPOCH_W] = tag.epoch;
    header[OH_NOT_LEARNED] = !tag.id_learned;
    header[OH_SHORT] = flags_any[FLAG_SHORT];
    header[OH_LONG] = flags_any[FLAG_LONG];
    header[OH_MISALIGNED] = flags_any[FLAG_MISALIGNED];
    header[OH_TIMING] = errors.timing_err;
    header[HDR_BX_LSB+:BX_W] = tag.bx;
    header[HDR_ID_LSB+:EVENT_ID_W] = tag.event_id;
  end

  tag_t frame_tag_q;
  errors_t frame_errors_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_start <= 1'b0;
    end else begin
      frame_start <= ready;
    end
  end

  always_ff @(posedge clk) begin
    if (ready) begin
      frame_header <= header;
      frame_tag_q <= tag;
      frame_errors_q <= errors;
    end
  end

  // Event status, S + OUT_DELAY
  tower_counts_t tower_counts;
  em_counts_t em_counts;
  jet_counts_t jet_counts;
  dpf_calo_status_t status_next;

  assign tower_counts = tower_q[pop_ptr_q];
  assign em_counts = em_q[pop_ptr_q];
  assign jet_counts = jet_q[pop_ptr_q];

  always_comb begin
    status_next.event_id = frame_tag_q.event_id;
    status_next.bx = frame_tag_q.bx;
    status_next.epoch = frame_tag_q.epoch;
    status_next.id_learned = frame_tag_q.id_learned;
    status_next.link_flags = frame_errors_q.link_flags;
    status_next.timing_err = frame_errors_q.timing_err;
    status_next.dropped = frame_errors_q.drops;
    status_next.masked = tower_counts.masked;
    status_next.saturated = tower_counts.saturated;
    status_next.em_sent = em_counts.sent;
    status_next.em_failed = em_counts.failed;
    status_next.had_sent = had_q[pop_ptr_q];
    status_next.jets_found = jet_counts.found;
    status_next.jets_below = jet_counts.below;
    status_next.jets_sent = jet_counts.sent;
    status_next.jets_truncated = jet_counts.truncated;
  end

  // The status goes quiet in the first cycle of a core reset, as the output links do.
  logic status_valid_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      status_valid_q <= 1'b0;
    end else begin
      status_valid_q <= frame_start;
    end
  end

  assign status_valid = status_valid_q && !rst;

  always_ff @(posedge clk) begin
    if (frame_start) begin
      status <= status_next;
      event_bank <= frame_tag_q.bank;
    end
  end

endmodule
