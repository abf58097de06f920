// Output link of one track finder lane.
// We count the fit results of each event over the 64 cycles after track.start and write the kept track words into a
// 128-entry FIFO. The status unit starts the frame one cycle before the header leaves, and the header takes the
// event's kept count. The FIFO reads run two cycles ahead of the words on the link, so track j leaves at S + 200 + j
// while the next event is already being written behind it.
module dpf_tf_output
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst,

    dpf_tf_track_if.sink track,

    input logic frame_start,
    input logic [63:0] frame_header,

    output logic [TRACKS_W-1:0] kept,
    output logic [TRACKS_W-1:0] rejected,
    output logic [TRACKS_W-1:0] duplicates,

    output logic out_valid,
    output logic out_eoe,
    output logic [63:0] out_data
);

  localparam int unsigned PTR_W = $clog2(OUT_FIFO_DEPTH);
  localparam int unsigned INDEX_W = $clog2(LANE_TRACKS);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(LANE_TRACKS - 1);

  // Result window of one event
  logic window_q;
  logic [INDEX_W-1:0] index_q;
  logic counting;
  logic closing;

  assign counting = track.start || window_q;
  assign closing  = window_q && (index_q == LAST_INDEX);

  always_ff @(posedge clk) begin
    if (rst) begin
      window_q <= 1'b0;
      index_q  <= '0;
    end else if (track.start) begin
      window_q <= 1'b1;
      index_q  <= INDEX_W'(1);
    end else if (window_q) begin
      window_q <= !closing;
      index_q  <= index_q + 1'b1;
    end
  end

  // Result counts
  logic [TRACKS_W-1:0] kept_q;
  logic [TRACKS_W-1:0] rejected_q;
  logic [TRACKS_W-1:0] duplicates_q;
  logic [TRACKS_W-1:0] kept_next;
  logic [TRACKS_W-1:0] rejected_next;
  logic [TRACKS_W-1:0] duplicates_next;
  logic write_enable;

  assign write_enable = counting && track.valid && track.kept;
  assign kept_next = (track.start ? '0 : kept_q) + TRACKS_W'(write_enable);
  assign rejected_next = (track.start ? '0 : rejected_q) + TRACKS_W'(counting && track.valid && track.rejected);
  assign duplicates_next = (track.start ? '0 : duplicates_q) + TRACKS_W'(counting && track.valid && track.duplicate);

  always_ff @(posedge clk) begin
    if (rst) begin
      kept_q <= '0;
      rejected_q <= '0;
      duplicates_q <= '0;
      kept <= '0;
      rejected <= '0;
      duplicates <= '0;
    end else begin
      if (counting) begin
        kept_q <= kept_next;
        rejected_q <= rejected_next;
        duplicates_q <= duplicates_next;
      end
      if (closing) begin
        kept <= kept_next;
        rejected <= rejected_next;
        duplicates <= duplicates_next;
      end
    end
  end

  // Track FIFO
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic read_enable;
  logic [63:0] read_data;

  dpf_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .write_enable(write_enable),
      .write_address(write_ptr_q),
      .write_data(track.word),
      .read_enable(read_enable),
      .read_address(read_ptr_q),
      .read_data(read_data)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (write_enable) write_ptr_q <= write_ptr_q + 1'b1;
      if (read_enable) read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  // Frame reads
  logic [TRACKS_W-1:0] reads_left_q;
  logic read_q;
  logic read_last_q;
  logic read_last;

  assign read_enable = frame_start ? (kept != '0) : (reads_left_q != '0);
  assign read_last   = frame_start ? (kept == TRACKS_W'(1)) : (reads_left_q == TRACKS_W'(1));

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_left_q <= '0;
      read_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      if (frame_start) begin
        reads_left_q <= (kept != '0) ? kept - 1'b1 : '0;
      end else if (reads_left_q != '0) begin
        reads_left_q <= reads_left_q - 1'b1;
      end
      read_q <= read_enable;
      read_last_q <= read_enable && read_last;
    end
  end

  // Link words
  // The link goes quiet in the first cycle of a core reset, not one cycle later, so the registered word is gated.
  logic out_valid_q;
  logic out_eoe_q;
  logic [63:0] out_data_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
      out_eoe_q   <= 1'b0;
      out_data_q  <= '0;
    end else if (frame_start) begin
      out_valid_q <= 1'b1;
      out_eoe_q   <= (kept == '0);
      out_data_q  <= frame_header | 64'(kept);
    end else if (read_q) begin
      out_valid_q <= 1'b1;
      out_eoe_q   <= read_last_q;
      out_data_q  <= read_data;
    end else begin
      out_valid_q <= 1'b0;
      out_eoe_q   <= 1'b0;
      out_data_q  <= '0;
    end
  end

  assign out_valid = out_valid_q && !rst;
  assign out_eoe   = out_eoe_q && !rst;
  assign out_data  = rst ? '0 : out_data_q;

endmodule
