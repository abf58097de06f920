// Reduced stand-in for dpf_pkg, read instead of it by the commit time and bank write proof
package dpf_pkg;

  localparam int unsigned BX_CYCLES = 11;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned CFG_WORDS = 256;
  localparam int unsigned CFG_ADDR_W = 8;

  typedef enum logic [1:0] {
    COMMIT_IDLE = 2'd0,
    COMMIT_DRAIN = 2'd1,
    COMMIT_COPY = 2'd2,
    COMMIT_ORBIT = 2'd3
  } dpf_commit_phase_e;

  // One bit per configuration word, so every copy cycle still writes a bit of its own
  typedef logic [CFG_WORDS-1:0] dpf_cfg_t;

  function automatic dpf_cfg_t dpf_cfg_default(input int unsigned n_regions);
    return dpf_cfg_t'(n_regions);
  endfunction

  function automatic logic [31:0] dpf_cfg_read(input dpf_cfg_t cfg, input logic [CFG_ADDR_W-1:0] index);
    return {31'd0, cfg[index]};
  endfunction

  function automatic dpf_cfg_t dpf_cfg_write(input dpf_cfg_t cfg, input logic [CFG_ADDR_W-1:0] index,
                                             input logic [31:0] word);
    dpf_cfg_t next;
    next = cfg;
    next[index] = word[0];
    return next;
  endfunction

endpackage
