// Reduced stand-in for dpf_pkg, read instead of it by the sector merge proof
package dpf_pkg;

  localparam int unsigned REGION_W = 2;
  localparam int unsigned N_REGION_CANDS = 3;
  localparam int unsigned N_OUT = 8;
  localparam int unsigned PT_W = 2;

  // Only the fields the merge looks at, the rest ride along with them through the network
  typedef struct packed {
    logic valid;
    logic [PT_W-1:0] pt;
  } dpf_cand_t;

endpackage
