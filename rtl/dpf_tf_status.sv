// Event status of the track finder.
// Each event's tag is taken from the lanes at S + 17 and its link errors and drops at S + 80, into a small table
// written and read in event order. The front counts arrive at S + 160 and start the countdown to the frame, so the
// output lanes get their frame start and header at S + 198 and the status port follows at S + 199 with the lane
// counts of the output lanes.
module dpf_tf_status
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst,

    dpf_lane_if.sink lanes,
    dpf_tf_front_if.sink front,

    input logic [N_LANES-1:0][TRACKS_W-1:0] kept,
    input logic [N_LANES-1:0][TRACKS_W-1:0] rejected,
    input logic [N_LANES-1:0][TRACKS_W-1:0] duplicates,

    output logic frame_start,
    output logic [63:0] frame_header,

    output logic status_valid,
    output dpf_tf_status_t status,
    output logic event_bank
);

  // Events between the tag and the frame start: at most three, so four entries
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned PTR_W = $clog2(ENTRIES);
  // The countdown ends in S + 197, two cycles before the header leaves
  localparam int unsigned HOLD = HEADER_CYCLE - FRONT_STAT_CYCLE - 3;
  localparam int unsigned HOLD_W = $clog2(HOLD + 1);

  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BX_W-1:0] bx;
    logic [EPOCH_W-1:0] epoch;
    logic id_learned;
    logic bank;
  } tag_t;

  typedef struct packed {
    logic [TF_LINK_FLAGS_W-1:0] link_flags;
    logic timing_err;
    logic [COUNT_W-1:0] drops;
  } errors_t;

  tag_t [ENTRIES-1:0] tag_q;
  errors_t [ENTRIES-1:0] errors_q;
  logic [PTR_W-1:0] tag_ptr_q;
  logic [PTR_W-1:0] errors_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;

  // Event tag table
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

  // Front counts and countdown to the frame
  logic [COUNT_W-1:0] excess_q;
  logic [OVERFLOW_W-1:0] overflow_q;
  logic [N_LANES-1:0][CAND_W-1:0] candidates_q;
  logic [N_LANES-1:0][CAND_W-1:0] truncated_q;
  logic waiting_q;
  logic [HOLD_W-1:0] hold_q;
  logic ready;

  assign ready = waiting_q && (hold_q == '0);

  always_ff @(posedge clk) begin
    if (front.valid) begin
      excess_q <= front.excess;
      overflow_q <= front.overflow;
      candidates_q <= front.candidates;
      truncated_q <= front.truncated;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tag_ptr_q <= '0;
      errors_ptr_q <= '0;
      read_ptr_q <= '0;
      waiting_q <= 1'b0;
      hold_q <= '0;
    end else begin
      if (lanes.first) tag_ptr_q <= tag_ptr_q + 1'b1;
      if (lanes.last) errors_ptr_q <= errors_ptr_q + 1'b1;
      if (ready) read_ptr_q <= read_ptr_q + 1'b1;
      if (front.valid) begin
        waiting_q <= 1'b1;
        hold_q <= HOLD_W'(HOLD);
      end else if (ready) begin
        waiting_q <= 1'b0;
      end else if (waiting_q) begin
        hold_q <= hold_q - 1'b1;
      end
    end
  end

  // Frame start and header, S + 198
  tag_t tag;
  errors_t errors;
  logic [2:0] flags_any;
  logic [63:0] header;

  assign tag = tag_q[read_ptr_q];
  assign errors = errors_q[read_ptr_q];

  always_comb begin
    flags_any = '0;
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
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
    header[HDR_TYPE_LSB+:HDR_TYPE_W] = TYPE_TRACK_OUT;
  end

  tag_t frame_tag_q;
  errors_t frame_errors_q;
  logic [COUNT_W-1:0] frame_excess_q;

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
      frame_excess_q <= excess_q;
    end
  end

  // Event status, S + 199
  dpf_tf_status_t status_next;

  always_comb begin
    status_next.event_id = frame_tag_q.event_id;
    status_next.bx = frame_tag_q.bx;
    status_next.epoch = frame_tag_q.epoch;
    status_next.id_learned = frame_tag_q.id_learned;
    status_next.link_flags = frame_errors_q.link_flags;
    status_next.timing_err = frame_errors_q.timing_err;
    status_next.dropped = frame_errors_q.drops + frame_excess_q;
    status_next.overflow = overflow_q;
    status_next.candidates = candidates_q;
    status_next.truncated = truncated_q;
    status_next.rejected = rejected;
    status_next.duplicates = duplicates;
    status_next.tracks = kept;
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
