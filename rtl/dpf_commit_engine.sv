// Commit engine and live configuration banks
//
// A commit drains the inactive bank, copies the shadow words into it one per cycle while the CRC runs, and then
// waits for the next orbit boundary, where a matching CRC flips the active bank and bumps the epoch. The engine sits
// in the core reset domain, and an APB reset also aborts it because the shadow it copies from is being reset. Only
// the bits set in MASKS are stored, the others read as 0.
module dpf_commit_engine
  import dpf_base_pkg::*;
#(
    parameter int unsigned WORDS = 256,
    parameter int unsigned ADDR_W = $clog2(WORDS),
    parameter logic [WORDS-1:0][31:0] DEFAULTS = '0,
    parameter logic [WORDS-1:0][31:0] MASKS = '1
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic commit_start,
    input logic [WORDS-1:0][31:0] shadow,
    input logic [31:0] expected_crc,

    input logic slot_start,
    input logic orbit_pre,
    input logic event_done,
    input logic event_bank,

    input  logic [ADDR_W-1:0] live_index,
    output logic [      31:0] live_word,

    output dpf_commit_phase_e phase,
    output logic active_bank,
    output logic [EPOCH_W-1:0] epoch,
    output logic rejected,
    output logic [31:0] last_crc,
    output logic commit_applied,
    output logic commit_rejected,

    output logic [WORDS-1:0][31:0] bank_a,
    output logic [WORDS-1:0][31:0] bank_b
);

  localparam int unsigned INFLIGHT_W = 4;
  localparam logic [ADDR_W-1:0] LAST_WORD = ADDR_W'(WORDS - 1);

  logic abort;
  logic [1:0][INFLIGHT_W-1:0] inflight;
  logic inactive_idle;
  logic [ADDR_W-1:0] copy_index;
  logic [WORDS-1:0][31:0] shadow_masked;
  logic [ADDR_W-1:0] fetch_index;
  logic [31:0] copy_word;
  logic [31:0] crc_state;
  logic [31:0] crc_next;
  logic [31:0] crc_final;
  logic crc_match;
  logic copy_we;
  logic copy_last;
  logic decide;
  logic crc_ok;
  logic [WORDS-1:0][31:0] bank_a_q;
  logic [WORDS-1:0][31:0] bank_b_q;

  assign abort = rst_core || rst_apb;

  // Events in flight per bank
  for (genvar b = 0; b < 2; b++) begin : g_inflight
    localparam logic BANK = 1'(b);
    logic start_here;
    logic done_here;

    assign start_here = slot_start && (active_bank == BANK);
    assign done_here  = event_done && (event_bank == BANK);

    always_ff @(posedge clk) begin
      if (rst_core) begin
        inflight[b] <= '0;
      end else if (start_here && !done_here) begin
        inflight[b] <= inflight[b] + 1'b1;
      end else if (done_here && !start_here) begin
        inflight[b] <= inflight[b] - 1'b1;
      end
    end
  end

  assign inactive_idle = inflight[!active_bank] == '0;

  // Phases
  assign copy_we = (phase == COMMIT_COPY) && !abort;
  assign copy_last = copy_we && (copy_index == LAST_WORD);

  always_ff @(posedge clk) begin
    if (abort) begin
      phase <= COMMIT_IDLE;
      copy_index <= '0;
    end else begin
      case (phase)
        COMMIT_IDLE: begin
          if (commit_start) phase <= COMMIT_DRAIN;
        end
        COMMIT_DRAIN: begin
          if (inactive_idle) phase <= COMMIT_COPY;
        end
        COMMIT_COPY: begin
          copy_index <= copy_index + 1'b1;
          if (copy_last) phase <= orbit_pre ? COMMIT_IDLE : COMMIT_ORBIT;
        end
        COMMIT_ORBIT: begin
          if (orbit_pre) phase <= COMMIT_IDLE;
        end
        default: phase <= COMMIT_IDLE;
      endcase
    end
  end

  // Shadow word fetch and CRC
  assign shadow_masked = shadow & MASKS;
  assign fetch_index   = (phase == COMMIT_COPY) ? copy_index + 1'b1 : '0;

  // The shadow is locked while a commit is pending, so the next word is read a cycle ahead to keep the wide mux out
  // of the CRC and flip decision path.
  always_ff @(posedge clk) begin
    copy_word <= shadow_masked[fetch_index];
    crc_state <= (phase == COMMIT_COPY) ? crc_next : '1;
  end

  dpf_crc32 u_crc (
      .crc_in (crc_state),
      .data   (copy_word),
      .crc_out(crc_next)
  );

  assign crc_final = ~crc_next;

  // Apply or reject at the orbit boundary
  assign decide = !abort && orbit_pre && ((phase == COMMIT_ORBIT) || copy_last);
  assign crc_ok = (phase == COMMIT_ORBIT) ? crc_match : (crc_final == expected_crc);
  assign commit_applied = decide && crc_ok;
  assign commit_rejected = decide && !crc_ok;

  always_ff @(posedge clk) begin
    if (rst_core) begin
      last_crc  <= '0;
      crc_match <= 1'b0;
      rejected  <= 1'b0;
    end else begin
      if (copy_last) begin
        last_crc  <= crc_final;
        crc_match <= crc_final == expected_crc;
      end
      if (commit_applied) begin
        rejected <= 1'b0;
      end else if (commit_rejected) begin
        rejected <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_core) begin
      active_bank <= 1'b0;
      epoch <= '0;
    end else if (commit_applied) begin
      active_bank <= !active_bank;
      epoch <= epoch + 1'b1;
    end
  end

  // Live banks
  // Every word is held whole, and the bits outside MASKS leave as constant 0, so synthesis removes their flops.
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    localparam logic [ADDR_W-1:0] INDEX = ADDR_W'(w);

    always_ff @(posedge clk) begin
      if (rst_core) begin
        bank_a_q[w] <= DEFAULTS[w];
      end else if (copy_we && active_bank && copy_index == INDEX) begin
        bank_a_q[w] <= copy_word;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_core) begin
        bank_b_q[w] <= DEFAULTS[w];
      end else if (copy_we && !active_bank && copy_index == INDEX) begin
        bank_b_q[w] <= copy_word;
      end
    end
  end

  assign bank_a = bank_a_q & MASKS;
  assign bank_b = bank_b_q & MASKS;

  assign live_word = active_bank ? bank_b[live_index] : bank_a[live_index];

endmodule
