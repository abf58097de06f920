// Frame receiver of one input link.
// A header inside its window with the right BX, and the expected event ID once that is learned, opens an accepted
// frame. Any other header opens a rejected frame, and a non-header word seen with no frame open is a stray. Accepted
// objects go out tagged with the slot parity and their index, while drops and the short, long and misaligned flags
// are kept per slot parity until the event builder reads them.
module dpf_link_rx
  import dpf_base_pkg::*;
#(
    parameter logic [HDR_TYPE_W-1:0] HDR_TYPE = TYPE_TRACK
) (
    input logic clk,
    input logic rst,

    input logic valid,
    input logic eoe,
    input logic [63:0] data,

    dpf_timing_if.sink tim,
    input logic learned,
    input logic [EVENT_ID_W-1:0] expected_id,

    output logic push,
    output logic [63:0] push_word,
    output logic push_parity,
    output logic [5:0] push_index,

    output logic drop,
    output logic drop_parity,

    output logic [1:0][2:0] flags,
    output logic header_ok,
    output logic [EVENT_ID_W-1:0] header_id
);

  localparam int unsigned LEFT_W = 7;
  localparam logic [6:0] LATE_DEADLINE = 7'(DEADLINE - SLOT_CYCLES);

  typedef enum logic [1:0] {
    FRAME_IDLE = 2'd0,
    FRAME_ACCEPTED = 2'd1,
    FRAME_REJECTED = 2'd2
  } frame_e;

  frame_e frame_q;
  frame_e frame_d;
  logic [LEFT_W-1:0] left_q;
  logic [LEFT_W-1:0] left_d;
  logic [5:0] index_q;
  logic [5:0] index_d;
  logic frame_parity_q;
  logic frame_parity_d;

  logic header_seen_q;
  logic header_taken_q;
  logic header_ok_q;
  logic [EVENT_ID_W-1:0] header_id_q;
  logic [1:0][2:0] flags_q;
  logic [1:0][2:0] flag_set;

  // Slot decode
  logic parity;
  logic in_window;
  logic window_end;
  logic at_deadline;

  assign parity = tim.slot_count[0];
  assign in_window = (tim.slot_cycle < 7'(LINK_WINDOW));
  assign window_end = tim.running && (tim.slot_cycle == 7'(LINK_WINDOW));
  assign at_deadline = (frame_parity_q != parity) && (tim.slot_cycle == LATE_DEADLINE);

  // Header decode
  logic header_shaped;
  logic [HDR_COUNT_W-1:0] count;
  logic over_count;
  logic [LEFT_W-1:0] objects;
  logic bx_match;
  logic id_match;
  logic examine;
  logic well_formed;
  logic accept;

  assign header_shaped = (data[HDR_TYPE_LSB+:HDR_TYPE_W] == HDR_TYPE);
  assign count = data[HDR_COUNT_LSB+:HDR_COUNT_W];
  assign over_count = (count > HDR_COUNT_W'(MAX_LINK_OBJ));
  assign objects = over_count ? LEFT_W'(MAX_LINK_OBJ) : LEFT_W'(count);
  assign bx_match = (data[HDR_BX_LSB+:BX_W] == tim.slot_bx);
  assign id_match = (data[HDR_ID_LSB+:EVENT_ID_W] == expected_id);
  assign examine = tim.running && valid && (frame_q == FRAME_IDLE);
  assign well_formed = header_shaped && in_window && !header_seen_q && bx_match;
  assign accept = well_formed && (!learned || id_match);

  // Frame state and flag events
  always_comb begin
    frame_d = frame_q;
    left_d = left_q;
    index_d = index_q;
    frame_parity_d = frame_parity_q;
    flag_set = '0;
    push = 1'b0;
    drop = 1'b0;
    drop_parity = parity;

    if (frame_q != FRAME_IDLE) begin
      if (valid) begin
        push = (frame_q == FRAME_ACCEPTED);
        drop = (frame_q == FRAME_REJECTED);
        drop_parity = frame_parity_q;
        left_d = left_q - 1'b1;
        index_d = index_q + 1'b1;
        if (left_q == LEFT_W'(1) || eoe) begin
          frame_d = FRAME_IDLE;
        end
        if (frame_q == FRAME_ACCEPTED) begin
          flag_set[frame_parity_q][FLAG_LONG]  = (left_q == LEFT_W'(1)) && !eoe;
          flag_set[frame_parity_q][FLAG_SHORT] = (left_q != LEFT_W'(1)) && eoe;
        end
      end else begin
        frame_d = FRAME_IDLE;
        flag_set[frame_parity_q][FLAG_SHORT] = (frame_q == FRAME_ACCEPTED);
      end
      if (at_deadline && frame_d != FRAME_IDLE) begin
        frame_d = FRAME_IDLE;
        flag_set[frame_parity_q][FLAG_SHORT] = (frame_q == FRAME_ACCEPTED);
      end
    end else if (examine) begin
      if (!header_shaped) begin
        drop = 1'b1;
        flag_set[parity][FLAG_MISALIGNED] = 1'b1;
      end else begin
        left_d = objects;
        index_d = '0;
        frame_parity_d = parity;
        if (accept) begin
          flag_set[parity][FLAG_LONG]  = over_count || (objects == '0 && !eoe);
          flag_set[parity][FLAG_SHORT] = (objects != '0) && eoe;
          if (objects != '0 && !eoe) begin
            frame_d = FRAME_ACCEPTED;
          end
        end else begin
          flag_set[parity][FLAG_MISALIGNED] = 1'b1;
          if (objects != '0 && !eoe) begin
            frame_d = FRAME_REJECTED;
          end
        end
      end
    end

    if (window_end && !header_taken_q) begin
      flag_set[parity][FLAG_MISALIGNED] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_q <= FRAME_IDLE;
      left_q <= '0;
      index_q <= '0;
      frame_parity_q <= 1'b0;
    end else begin
      frame_q <= frame_d;
      left_q <= left_d;
      index_q <= index_d;
      frame_parity_q <= frame_parity_d;
    end
  end

  // Window bookkeeping
  always_ff @(posedge clk) begin
    if (rst) begin
      header_seen_q <= 1'b0;
      header_taken_q <= 1'b0;
      header_ok_q <= 1'b0;
    end else begin
      header_seen_q  <= in_window && (header_seen_q || (examine && header_shaped));
      header_taken_q <= in_window && (header_taken_q || (examine && accept));
      if (tim.slot_start) begin
        header_ok_q <= examine && well_formed;
      end else if (examine && well_formed) begin
        header_ok_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (examine && well_formed) begin
      header_id_q <= data[HDR_ID_LSB+:EVENT_ID_W];
    end
  end

  // Flags per slot parity
  always_ff @(posedge clk) begin
    if (rst) begin
      flags_q <= '0;
    end else begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (tim.slot_start && parity == 1'(p)) begin
          flags_q[p] <= flag_set[p];
        end else begin
          flags_q[p] <= flags_q[p] | flag_set[p];
        end
      end
    end
  end

  assign push_word = data;
  assign push_parity = frame_parity_q;
  assign push_index = index_q;
  assign flags = flags_q;
  assign header_ok = header_ok_q;
  assign header_id = header_id_q;

endmodule
