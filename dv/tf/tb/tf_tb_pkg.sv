// Track finder testbench constants and status layout
package tf_tb_pkg;

  localparam int N_LINKS = 6;
  localparam int N_OUT = 2;
  localparam int HEADER_CYCLE = 199;
  localparam int MAX_TRACKS = 64;
  localparam int MAX_LATENCY = 263;
  localparam int ADDR_W = 13;

  // Status port, event_id in the most significant bits, lane 1 above lane 0
  typedef struct packed {
    logic [15:0] event_id;
    logic [11:0] bx;
    logic [7:0] epoch;
    logic id_learned;
    logic [17:0] link_flags;
    logic timing_err;
    logic [9:0] dropped;
    logic [14:0] overflow;
    logic [1:0][10:0] candidates;
    logic [1:0][10:0] truncated;
    logic [1:0][6:0] rejected;
    logic [1:0][6:0] duplicates;
    logic [1:0][6:0] tracks;
  } status_t;

  localparam int STATUS_W = $bits(status_t);

  // Field names and values in S line order, for messages and comparison
  localparam int STATUS_FIELDS = 18;

  function automatic void status_fields(input status_t s, output longint values[STATUS_FIELDS]);
    values[0] = longint'(s.event_id);
    values[1] = longint'(s.bx);
    values[2] = longint'(s.epoch);
    values[3] = longint'(s.id_learned);
    values[4] = longint'(s.link_flags);
    values[5] = longint'(s.timing_err);
    values[6] = longint'(s.dropped);
    values[7] = longint'(s.overflow);
    for (int k = 0; k < 2; k++) begin
      values[8 + k] = longint'(s.candidates[k]);
      values[10 + k] = longint'(s.truncated[k]);
      values[12 + k] = longint'(s.rejected[k]);
      values[14 + k] = longint'(s.duplicates[k]);
      values[16 + k] = longint'(s.tracks[k]);
    end
  endfunction

  function automatic string status_name(input int field);
    string names[STATUS_FIELDS] = '{"event_id", "bx", "epoch", "id_learned", "link_flags", "timing_err", "dropped",
                                    "overflow", "cand0", "cand1", "trunc0", "trunc1", "rej0", "rej1", "dup0",
                                    "dup1", "trk0", "trk1"};
    return names[field];
  endfunction

endpackage
