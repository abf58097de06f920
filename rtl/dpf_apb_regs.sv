// APB register file of Dahlia-PF
//
// A zero-wait-state APB4 slave that holds the shadow bank, EXPECTED_CRC, the interrupt registers and the event
// counters, and decodes every access into its error response. Reads are combinational in the access phase. The
// shadow bank, EXPECTED_CRC and IRQ_MASK are in the APB reset domain, IRQ_STATUS and the counters in the core domain.
module dpf_apb_regs
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    input logic locked,
    input logic id_learned,
    input logic marker_err,
    input logic event_done,
    input logic [LINK_FLAGS_W-1:0] event_link_flags,
    input logic event_timing_err,
    input dpf_causes_t event_causes,

    input dpf_commit_phase_e phase,
    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,
    input logic rejected,
    input logic [31:0] last_crc,
    input logic commit_applied,
    input logic commit_rejected,
    output logic commit_start,
    output dpf_cfg_t shadow,
    output logic [31:0] expected_crc,

    output logic [CFG_ADDR_W-1:0] live_index,
    input  logic [          31:0] live_word
);

  function automatic int unsigned counter_slot(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] slot;
    slot = (address - REG_CNT_EVENTS) >> 2;
    return 32'(slot);
  endfunction

  localparam dpf_cfg_t CFG_DEFAULT = dpf_cfg_default(N_REGIONS);

  localparam logic [APB_ADDR_W-1:0] CNT_LAST = REG_CNT_BOUNDARY;
  localparam int unsigned N_COUNTERS = counter_slot(CNT_LAST) + 1;
  localparam int unsigned CNT_EVENTS = 0;
  localparam int unsigned CNT_DROPS = counter_slot(REG_CNT_DROPS);
  localparam int unsigned CNT_OUTSIDE = counter_slot(REG_CNT_OUTSIDE);
  localparam int unsigned CNT_REGZ_TRUNC = counter_slot(REG_CNT_REGZ_TRUNC);
  localparam int unsigned CNT_REGION_TRUNC = counter_slot(REG_CNT_REGION_TRUNC);
  localparam int unsigned CNT_SECTOR_TRUNC = counter_slot(REG_CNT_SECTOR_TRUNC);
  localparam int unsigned CNT_PILEUP = counter_slot(REG_CNT_PILEUP);
  localparam int unsigned CNT_TIMING = counter_slot(REG_CNT_TIMING);
  localparam int unsigned CNT_APPLIED = counter_slot(REG_CNT_APPLIED);
  localparam int unsigned CNT_REJECTED = counter_slot(REG_CNT_REJECTED);
  localparam int unsigned CNT_LINK = counter_slot(REG_CNT_LINK_BASE);
  localparam int unsigned CNT_BOUNDARY = counter_slot(REG_CNT_BOUNDARY);
  localparam logic [31:0] BUILD0 = {8'(N_MU), 8'(N_EM), 8'(N_HAD), 8'(N_TRK)};
  localparam logic [31:0] BUILD1 = {4'd0, 12'(ORBIT_BX), 8'(N_OUT), 8'(N_REGIONS)};

  function automatic logic [31:0] merge_bytes(input logic [31:0] current, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] add_saturate(input logic [31:0] value, input logic [COUNT_W-1:0] increment);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(increment);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  logic access;
  logic pending;
  logic in_shadow;
  logic in_live;
  logic in_counters;
  logic [3:0] counter_index;
  logic [CFG_ADDR_W-1:0] word_index;
  logic [31:0] shadow_word;
  logic commit_request;
  logic clear_request;
  logic error;
  logic [31:0] read_data;
  logic shadow_we;
  logic expected_we;
  logic mask_we;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_mask;
  logic counters_clear;
  logic [N_COUNTERS-1:0][31:0] counter;
  logic [COUNT_W-1:0] counter_increment[N_COUNTERS];

  // Address decode
  assign access = psel && penable && !rst_apb;
  assign pending = phase != COMMIT_IDLE;
  assign word_index = paddr[2+:CFG_ADDR_W];
  assign in_shadow = (paddr[11:10] == SHADOW_BASE[11:10]) && (paddr[1:0] == 2'd0);
  assign in_live = (paddr[11:10] == LIVE_BASE[11:10]) && (paddr[1:0] == 2'd0);
  assign in_counters = (paddr >= REG_CNT_EVENTS) && (paddr <= CNT_LAST) && (paddr[1:0] == 2'd0);
  assign counter_index = 4'((paddr - APB_ADDR_W'(REG_CNT_EVENTS)) >> 2);
  assign live_index = word_index;
  assign shadow_word = dpf_cfg_read(shadow, word_index);
  assign commit_request = pstrb[0] && pwdata[CTRL_COMMIT];
  assign clear_request = pstrb[0] && pwdata[CTRL_CLEAR];

  // Read data and error response
  always_comb begin
    read_data = '0;
    error = 1'b0;
    if (in_shadow) begin
      read_data = shadow_word;
      error = pwrite && pending;
    end else if (in_live) begin
      read_data = live_word;
      error = pwrite || rst_core;
    end else if (in_counters) begin
      read_data = (32'(counter_index) < N_COUNTERS) ? counter[counter_index] : '0;
      error = pwrite || rst_core;
    end else begin
      case (paddr)
        REG_ID: begin
          read_data = BLOCK_ID;
          error = pwrite;
        end
        REG_BUILD0: begin
          read_data = BUILD0;
          error = pwrite;
        end
        REG_BUILD1: begin
          read_data = BUILD1;
          error = pwrite;
        end
        REG_CTRL: begin
          error = pwrite && ((commit_request && (pending || rst_core)) || (clear_request && rst_core));
        end
        REG_STATUS: begin
          read_data[ST_LOCKED] = locked;
          read_data[ST_ID_LEARNED] = id_learned;
          read_data[ST_PENDING] = pending;
          read_data[ST_PHASE_LSB+:2] = phase;
          read_data[ST_ACTIVE_BANK] = active_bank;
          read_data[ST_REJECTED] = rejected;
          read_data[ST_CORE_RESET] = rst_core;
          read_data[ST_EPOCH_LSB+:EPOCH_W] = epoch;
          error = pwrite;
        end
        REG_EXPECTED_CRC: begin
          read_data = expected_crc;
          error = pwrite && pending;
        end
        REG_LAST_CRC: begin
          read_data = last_crc;
          error = pwrite;
        end
        REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status;
        REG_IRQ_MASK: read_data[IRQ_W-1:0] = irq_mask;
        default: error = 1'b1;
      endcase
    end
  end

  assign pready = !rst_apb;
  assign pslverr = access && error;
  assign prdata = (access && !pwrite && !error) ? read_data : '0;

  // Write strobes
  assign shadow_we = access && pwrite && !error && in_shadow;
  assign expected_we = access && pwrite && !error && (paddr == REG_EXPECTED_CRC);
  assign mask_we = access && pwrite && (paddr == REG_IRQ_MASK);
  assign irq_clear = (access && pwrite && (paddr == REG_IRQ_STATUS) && pstrb[0]) ? pwdata[IRQ_W-1:0] : '0;
  assign commit_start = access && pwrite && !error && (paddr == REG_CTRL) && commit_request;
  assign counters_clear = access && pwrite && !error && (paddr == REG_CTRL) && clear_request;

  // APB domain registers
  always_ff @(posedge clk) begin
    if (rst_apb) begin
      shadow <= CFG_DEFAULT;
    end else if (shadow_we) begin
      shadow <= dpf_cfg_write(shadow, word_index, merge_bytes(shadow_word, pwdata, pstrb));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_apb) begin
      expected_crc <= '0;
      irq_mask <= '0;
    end else begin
      if (expected_we) expected_crc <= merge_bytes(expected_crc, pwdata, pstrb);
      if (mask_we && pstrb[0]) irq_mask <= pwdata[IRQ_W-1:0];
    end
  end

  // Interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_APPLIED] = commit_applied;
    irq_set[IRQ_REJECTED] = commit_rejected;
    irq_set[IRQ_LINK] = event_done && (event_link_flags != '0);
    irq_set[IRQ_TIMING] = event_done && event_timing_err;
  end

  always_ff @(posedge clk) begin
    if (rst_core) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = (irq_status & irq_mask) != '0;

  // Counters
  always_comb begin
    for (int unsigned k = 0; k < N_COUNTERS; k++) begin
      counter_increment[k] = '0;
    end
    if (event_done) begin
      counter_increment[CNT_EVENTS] = COUNT_W'(1);
      counter_increment[CNT_DROPS] = event_causes.drops;
      counter_increment[CNT_OUTSIDE] = event_causes.outside;
      counter_increment[CNT_REGZ_TRUNC] = event_causes.regz_trunc;
      counter_increment[CNT_REGION_TRUNC] = event_causes.region_trunc;
      counter_increment[CNT_SECTOR_TRUNC] = event_causes.sector_trunc;
      counter_increment[CNT_PILEUP] = event_causes.pileup;
      counter_increment[CNT_BOUNDARY] = event_causes.boundary;
      for (int unsigned l = 0; l < N_LINKS; l++) begin
        counter_increment[CNT_LINK+l] = COUNT_W'(event_link_flags[3*l+:3] != 3'd0);
      end
    end
    counter_increment[CNT_TIMING]   = COUNT_W'(marker_err);
    counter_increment[CNT_APPLIED]  = COUNT_W'(commit_applied);
    counter_increment[CNT_REJECTED] = COUNT_W'(commit_rejected);
  end

  // A clear restarts a counter from the increment of the same cycle, so no event is lost to a clear.
  for (genvar k = 0; k < N_COUNTERS; k++) begin : g_counter
    always_ff @(posedge clk) begin
      if (rst_core) begin
        counter[k] <= '0;
      end else begin
        counter[k] <= add_saturate(counters_clear ? '0 : counter[k], counter_increment[k]);
      end
    end
  end

endmodule
