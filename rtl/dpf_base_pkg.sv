// Schedule, link format and register map shared by the blocks built on the common units
package dpf_base_pkg;

  // Clock and slot schedule
  localparam int unsigned BX_CYCLES = 11;
  localparam int unsigned SLOT_BX = 6;
  localparam int unsigned SLOT_CYCLES = BX_CYCLES * SLOT_BX;
  localparam int unsigned LINK_WINDOW = 16;
  localparam int unsigned MAX_LINK_OBJ = 64;
  localparam int unsigned DEADLINE = LINK_WINDOW + MAX_LINK_OBJ - 1;
  localparam int unsigned ALIGN_START = LINK_WINDOW + 1;

  localparam int unsigned COUNT_W = 10;

  // Object fields
  // The calorimeter trigger leaves z0 at 0 and sets single quality bits, so it reads neither field's width.
  localparam int unsigned PT_W = 16;
  localparam int unsigned ETA_W = 10;
  localparam int unsigned PHI_W = 10;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned Z0_W = 10;
  localparam int unsigned QUAL_W = 4;
  localparam int unsigned OBJ_Z0_LSB = 36;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned OBJ_PT_LSB = 0;
  localparam int unsigned OBJ_ETA_LSB = 16;
  localparam int unsigned OBJ_PHI_LSB = 26;
  localparam int unsigned OBJ_QUAL_LSB = 46;

  // Link header
  localparam int unsigned HDR_COUNT_LSB = 0;
  localparam int unsigned HDR_COUNT_W = 8;
  localparam int unsigned HDR_BX_LSB = 32;
  localparam int unsigned BX_W = 12;
  localparam int unsigned HDR_ID_LSB = 44;
  localparam int unsigned EVENT_ID_W = 16;
  localparam int unsigned HDR_TYPE_LSB = 60;
  localparam int unsigned HDR_TYPE_W = 4;

  localparam logic [HDR_TYPE_W-1:0] TYPE_TRACK = 4'h1;
  localparam logic [HDR_TYPE_W-1:0] TYPE_HAD = 4'h2;
  localparam logic [HDR_TYPE_W-1:0] TYPE_EM = 4'h3;
  localparam logic [HDR_TYPE_W-1:0] TYPE_MU = 4'h4;
  // Type codes and header bits of the companion blocks, which Dahlia-PF itself never reads
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [HDR_TYPE_W-1:0] TYPE_TOWER = 4'h5;
  localparam logic [HDR_TYPE_W-1:0] TYPE_JET = 4'h6;
  localparam int unsigned OH_EPOCH_LSB = 8;
  localparam int unsigned OH_NOT_LEARNED = 16;
  localparam int unsigned OH_SHORT = 17;
  localparam int unsigned OH_LONG = 18;
  localparam int unsigned OH_MISALIGNED = 19;
  localparam int unsigned OH_TIMING = 20;
  /* verilator lint_on UNUSEDPARAM */

  // Link flags and epoch
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned FLAG_SHORT = 0;
  localparam int unsigned FLAG_LONG = 1;
  localparam int unsigned FLAG_MISALIGNED = 2;

  // Commit engine phases
  typedef enum logic [1:0] {
    COMMIT_IDLE  = 2'd0,
    COMMIT_DRAIN = 2'd1,
    COMMIT_COPY  = 2'd2,
    COMMIT_ORBIT = 2'd3
  } dpf_commit_phase_e;

  // Common APB registers (byte addresses)
  // The offsets are unsized so that they compare with an address of any width without a cast.
  localparam REG_ID = 'h000;
  localparam REG_BUILD0 = 'h004;
  localparam REG_BUILD1 = 'h008;
  localparam REG_CTRL = 'h00C;
  localparam REG_STATUS = 'h010;
  localparam REG_EXPECTED_CRC = 'h014;
  localparam REG_LAST_CRC = 'h018;
  localparam REG_IRQ_STATUS = 'h020;
  localparam REG_IRQ_MASK = 'h024;
  localparam REG_CNT_EVENTS = 'h040;

  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_CLEAR = 1;

  localparam int unsigned ST_LOCKED = 0;
  localparam int unsigned ST_ID_LEARNED = 1;
  localparam int unsigned ST_PENDING = 2;
  localparam int unsigned ST_PHASE_LSB = 3;
  localparam int unsigned ST_ACTIVE_BANK = 5;
  localparam int unsigned ST_REJECTED = 6;
  localparam int unsigned ST_CORE_RESET = 7;
  localparam int unsigned ST_EPOCH_LSB = 8;

  localparam int unsigned IRQ_APPLIED = 0;
  localparam int unsigned IRQ_REJECTED = 1;
  localparam int unsigned IRQ_LINK = 2;
  localparam int unsigned IRQ_TIMING = 3;
  localparam int unsigned IRQ_W = 4;

endpackage
