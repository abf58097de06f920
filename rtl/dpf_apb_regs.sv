// APB register file of the common units
//
// An APB4 slave with one wait state that holds the shadow bank, EXPECTED_CRC, the interrupt registers and the
// counters. The first cycle of an access phase decodes the transfer, samples the read data and performs the write,
// and the second returns prdata, pslverr and pready from flops. The shadow bank, EXPECTED_CRC and IRQ_MASK are in the
// APB reset domain, IRQ_STATUS and the counters in the core domain. The block around it decides what sets each
// interrupt bit and what each counter counts.
module dpf_apb_regs
  import dpf_base_pkg::*;
#(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned WORDS = 256,
    parameter logic [31:0] BLOCK_ID = '0,
    parameter logic [31:0] BUILD0 = '0,
    parameter logic [31:0] BUILD1 = '0,
    parameter int unsigned N_COUNTERS = 16,
    parameter int unsigned INC_W = 10,
    parameter logic [WORDS-1:0][31:0] DEFAULTS = '0,
    parameter logic [WORDS-1:0][31:0] MASKS = '1
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [ADDR_W-1:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    output logic [      31:0] prdata,
    output logic              pready,
    output logic              pslverr,
    output logic              irq,

    input logic locked,
    input logic id_learned,
    input logic [IRQ_W-1:0] irq_set,
    input logic [N_COUNTERS-1:0][INC_W-1:0] counter_increment,

    input dpf_commit_phase_e phase,
    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,
    input logic rejected,
    input logic [31:0] last_crc,
    output logic commit_start,
    output logic [WORDS-1:0][31:0] shadow,
    output logic [31:0] expected_crc,

    output logic [$clog2(WORDS)-1:0] live_index,
    input  logic [             31:0] live_word
);

  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned COUNTER_W = (N_COUNTERS > 1) ? $clog2(N_COUNTERS) : 1;
  localparam logic [ADDR_W-1:0] CNT_LAST = ADDR_W'(REG_CNT_EVENTS + 4 * (N_COUNTERS - 1));
  localparam logic [1:0] SHADOW_WINDOW = 2'd1;
  localparam logic [1:0] LIVE_WINDOW = 2'd2;

  // Each window spans a quarter of the address space, one word per four bytes.
  if (WORDS != 1 << (ADDR_W - 4)) begin : g_window_check
    $error("dpf_apb_regs: WORDS must fill a quarter of the address space");
  end

  function automatic logic [31:0] merge_bytes(input logic [31:0] current, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] add_saturate(input logic [31:0] value, input logic [INC_W-1:0] increment);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(increment);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  logic access;
  logic ready_q;
  logic [31:0] prdata_q;
  logic pslverr_q;
  logic pending;
  logic in_shadow;
  logic in_live;
  logic in_counters;
  logic [COUNTER_W-1:0] counter_index;
  logic [WORD_W-1:0] word_index;
  logic [31:0] shadow_word;
  logic commit_request;
  logic clear_request;
  logic error;
  logic [31:0] read_data;
  logic shadow_we;
  logic expected_we;
  logic mask_we;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_mask;
  logic counters_clear;
  logic [N_COUNTERS-1:0][31:0] counter;
  logic [WORDS-1:0][31:0] shadow_q;

  // Address decode
  // Only the first cycle of an access phase decodes, and the response flops end the transfer in the next one.
  assign access = psel && penable && !ready_q && !rst_apb;
  assign pending = phase != COMMIT_IDLE;
  assign word_index = paddr[2+:WORD_W];
  assign in_shadow = (paddr[ADDR_W-1-:2] == SHADOW_WINDOW) && (paddr[1:0] == 2'd0);
  assign in_live = (paddr[ADDR_W-1-:2] == LIVE_WINDOW) && (paddr[1:0] == 2'd0);
  assign in_counters = (paddr >= REG_CNT_EVENTS) && (paddr <= CNT_LAST) && (paddr[1:0] == 2'd0);
  assign counter_index = COUNTER_W'((paddr - ADDR_W'(REG_CNT_EVENTS)) >> 2);
  assign live_index = word_index;
  assign shadow_word = shadow[word_index];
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

  // Response
  always_ff @(posedge clk) begin
    if (rst_apb) begin
      ready_q   <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      ready_q   <= access;
      pslverr_q <= access && error;
      prdata_q  <= (access && !pwrite && !error) ? read_data : '0;
    end
  end

  // A transfer whose response would fall in the first cycle of an APB reset is held and decoded again after it,
  // so the slave never completes a transfer while it is in reset.
  assign pready = ready_q && !rst_apb;
  assign pslverr = pslverr_q;
  assign prdata = prdata_q;

  // Write strobes
  assign shadow_we = access && pwrite && !error && in_shadow;
  assign expected_we = access && pwrite && !error && (paddr == REG_EXPECTED_CRC);
  assign mask_we = access && pwrite && (paddr == REG_IRQ_MASK);
  assign irq_clear = (access && pwrite && (paddr == REG_IRQ_STATUS) && pstrb[0]) ? pwdata[IRQ_W-1:0] : '0;
  assign commit_start = access && pwrite && !error && (paddr == REG_CTRL) && commit_request;
  assign counters_clear = access && pwrite && !error && (paddr == REG_CTRL) && clear_request;

  // APB domain registers
  // Every shadow word is held whole, and the bits outside MASKS leave as constant 0, so synthesis removes their flops.
  for (genvar w = 0; w < WORDS; w++) begin : g_shadow
    localparam logic [WORD_W-1:0] INDEX = WORD_W'(w);

    always_ff @(posedge clk) begin
      if (rst_apb) begin
        shadow_q[w] <= DEFAULTS[w];
      end else if (shadow_we && word_index == INDEX) begin
        shadow_q[w] <= merge_bytes(shadow_word, pwdata, pstrb);
      end
    end
  end

  assign shadow = shadow_q & MASKS;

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
  always_ff @(posedge clk) begin
    if (rst_core) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = (irq_status & irq_mask) != '0;

  // Counters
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
