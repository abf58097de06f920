// Calorimeter trigger testbench constants and status layout
package calo_tb_pkg;

  localparam int N_LINKS = 4;
  localparam int N_OUT = 3;
  localparam int ADDR_W = 11;
  localparam int MAX_LATENCY = 300;
  localparam int HALO_COLUMNS = 14;

  // Output links
  localparam int LINK_HAD = 0;
  localparam int LINK_EM = 1;
  localparam int LINK_JETS = 2;
  localparam logic [3:0] OUT_TYPE[N_OUT] = '{4'h2, 4'h3, 4'h6};
  localparam int SUMS_WORDS = 2;

  // Status port, event_id in the most significant bits
  typedef struct packed {
    logic [15:0] event_id;
    logic [11:0] bx;
    logic [7:0] epoch;
    logic id_learned;
    logic [11:0] link_flags;
    logic timing_err;
    logic [9:0] dropped;
    logic [9:0] masked;
    logic [9:0] saturated;
    logic [5:0] em_sent;
    logic [5:0] em_failed;
    logic [5:0] had_sent;
    logic [4:0] jets_found;
    logic [4:0] jets_below;
    logic [4:0] jets_sent;
    logic [4:0] jets_truncated;
  } status_t;

  localparam int STATUS_W = $bits(status_t);

  // Fields in S line order, which is also the packed order
  localparam int STATUS_FIELDS = 16;
  localparam int FLAGS_FIELD = 4;
  localparam int FIELD_WIDTH[STATUS_FIELDS] = '{16, 12, 8, 1, 12, 1, 10, 10, 10, 6, 6, 6, 5, 5, 5, 5};

  localparam string STATUS_NAMES[STATUS_FIELDS] = '{"event_id", "bx", "epoch", "id_learned", "link_flags",
                                                    "timing_err", "dropped", "masked", "saturated", "em_sent",
                                                    "em_failed", "had_sent", "jets_found", "jets_below",
                                                    "jets_sent", "jets_truncated"};
  localparam int EM_SENT_FIELD = 9;
  localparam int HAD_SENT_FIELD = 11;
  localparam int JETS_SENT_FIELD = 14;

  function automatic longint status_field(input status_t status, input int field);
    int lsb = 0;
    for (int i = field + 1; i < STATUS_FIELDS; i++) lsb += FIELD_WIDTH[i];
    return longint'((STATUS_W'(status) >> lsb) & ~(STATUS_W'('1) << FIELD_WIDTH[field]));
  endfunction

  // Words after the header on each output link
  function automatic int header_count(input status_t status, input int link);
    case (link)
      LINK_HAD: return int'(status_field(status, HAD_SENT_FIELD));
      LINK_EM: return int'(status_field(status, EM_SENT_FIELD));
      default: return int'(status_field(status, JETS_SENT_FIELD)) + SUMS_WORDS;
    endcase
  endfunction

endpackage
