// Output link of one calorimeter trigger result stream.
// Every word of the stream goes into a 128-entry FIFO, and the words between two done pulses make up one event,
// whose count waits in a small queue. The status unit starts the frame one cycle before the header leaves, and the
// header takes the event's count. The FIFO reads run two cycles ahead of the words on the link, so word j leaves at
// S + OUT_DELAY + 1 + j while later events are still being written behind it.
module dpf_calo_out_lane
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter logic [HDR_TYPE_W-1:0] TYPE = TYPE_HAD
) (
    input logic clk,
    input logic rst,

    input logic word_valid,
    input logic [63:0] word,
    input logic done,

    input logic frame_start,
    input logic [63:0] frame_header,

    output logic out_valid,
    output logic out_eoe,
    output logic [63:0] out_data
);

  localparam int unsigned PTR_W = $clog2(OUT_FIFO_DEPTH);
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_PTR_W = $clog2(ENTRIES);

  // Word count of the open event
  // A word in the cycle of a done pulse already belongs to the next event.
  logic [HDR_COUNT_W-1:0] words_q;
  logic write_enable;

  assign write_enable = word_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      words_q <= '0;
    end else if (done) begin
      words_q <= HDR_COUNT_W'(word_valid);
    end else if (word_valid) begin
      words_q <= words_q + 1'b1;
    end
  end

  // Count queue
  logic [ENTRIES-1:0][HDR_COUNT_W-1:0] count_q;
  logic [ENTRY_PTR_W-1:0] push_ptr_q;
  logic [ENTRY_PTR_W-1:0] pop_ptr_q;
  logic [HDR_COUNT_W-1:0] count;

  assign count = count_q[pop_ptr_q];

  always_ff @(posedge clk) begin
    if (done) begin
      count_q[push_ptr_q] <= words_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      push_ptr_q <= '0;
      pop_ptr_q  <= '0;
    end else begin
      if (done) push_ptr_q <= push_ptr_q + 1'b1;
      if (frame_start) pop_ptr_q <= pop_ptr_q + 1'b1;
    end
  end

  // Word FIFO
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
      .write_data(word),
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
  logic [HDR_COUNT_W-1:0] reads_left_q;
  logic read_q;
  logic read_last_q;
  logic read_last;

  assign read_enable = frame_start ? (count != '0) : (reads_left_q != '0);
  assign read_last   = frame_start ? (count == HDR_COUNT_W'(1)) : (reads_left_q == HDR_COUNT_W'(1));

  always_ff @(posedge clk) begin
    if (rst) begin
      reads_left_q <= '0;
      read_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      if (frame_start) begin
        reads_left_q <= (count != '0) ? count - 1'b1 : '0;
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
  logic [63:0] header;

  always_comb begin
    header = frame_header;
    header[HDR_COUNT_LSB+:HDR_COUNT_W] = count;
    header[HDR_TYPE_LSB+:HDR_TYPE_W] = TYPE;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
      out_eoe_q   <= 1'b0;
      out_data_q  <= '0;
    end else if (frame_start) begin
      out_valid_q <= 1'b1;
      out_eoe_q   <= (count == '0);
      out_data_q  <= header;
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
