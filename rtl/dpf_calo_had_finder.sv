// Hadronic cluster finder on the residual towers left by the EM clusters of this sector and its neighbours.
// The sent EM seeds of a row reach our history three shifts after the EM finder took that row as its centre, so the
// residuals around row c are known once row c is at rows[8], and that is our centre. Like the EM finder we take a
// row in two passes, here in three stages: residuals, then seeds and sums, then the words.
module dpf_calo_had_finder
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA  = 32,
    parameter int unsigned N_CORE = 8
) (
    input logic clk,
    input logic rst,

    dpf_calo_window_if.sink window,
    dpf_calo_cfg_if.sink cfg,

    input logic sent_valid,
    input logic [N_CORE+2*COVER_HALO-1:0] sent,
    input logic [ROW_SLOT_W-1:0] sent_slot,
    input logic sent_parity,

    output logic [N_CORE/2-1:0] push_valid,
    output logic [N_CORE/2-1:0][63:0] push_word,
    output logic push_done,
    output logic push_parity
);

  localparam int unsigned POSITIONS = N_CORE / 2;
  localparam int unsigned RADIUS = CLUSTER_RADIUS;
  localparam int unsigned NEAR = 2 * RADIUS + 1;
  localparam int unsigned SPAN = POSITIONS + 2 * RADIUS;
  localparam int unsigned FIRST_COLUMN = HALO - RADIUS;
  localparam int unsigned HISTORY = NEAR + 2;
  localparam int unsigned EM_SHIFTS = 3;
  localparam int unsigned HISTORY_ROW = EM_LAG + EM_SHIFTS;
  localparam int unsigned CENTRE = HAD_LAG + EM_SHIFTS;
  localparam logic [ROW_SLOT_W-1:0] GAP_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);
  localparam logic [ETA_W-1:0] ETA_OFFSET = ETA_W'(TOWER_SIZE / 2) - ETA_W'(TOWER_SIZE * N_ETA / 2);
  localparam logic [ETA_W-1:0] STEP_UP = ETA_W'(POSITION_SHIFT);
  localparam logic [ETA_W-1:0] STEP_DOWN = -ETA_W'(POSITION_SHIFT);

  typedef struct packed {
    logic valid;
    logic half;
    logic done;
    logic parity;
    logic bank;
    logic [ETA_W-1:0] eta;
  } control_t;

  typedef struct packed {
    logic eta_up;
    logic eta_down;
    logic phi_up;
    logic phi_down;
  } shift_t;

  // The slot is kept for the bound checker, which matches each history row to its window row
  typedef struct packed {
    logic parity;
    logic [ROW_SLOT_W-1:0] slot;
    logic [N_CORE+2*COVER_HALO-1:0] sent;
  } history_t;

  if (CENTRE != HISTORY_ROW + RADIUS + 1 || CENTRE + RADIUS + 1 >= WINDOW_ROWS) begin : gen_centre_check
    $error("dpf_calo_had_finder: centre row %0d does not fit the history and the window", CENTRE);
  end

  // Sent EM seeds, history[k] belonging to window row HISTORY_ROW + k
  history_t [HISTORY-1:0] history_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      history_q <= '0;
    end else if (sent_valid) begin
      history_q <= {history_q[HISTORY-2:0], history_t'{parity: sent_parity, slot: sent_slot, sent: sent}};
    end
  end

  // Pass control
  logic half_q;
  logic centre_parity;
  logic centre_bank;
  logic [ROW_SLOT_W-1:0] centre_slot;
  control_t control;

  always_ff @(posedge clk) begin
    if (rst) begin
      half_q <= 1'b0;
    end else begin
      half_q <= window.shift;
    end
  end

  assign centre_parity = window.rows[CENTRE].parity;
  assign centre_bank   = window.rows[CENTRE].bank;
  assign centre_slot   = window.rows[CENTRE].slot;

  always_comb begin
    control.valid = window.shift || half_q;
    control.half = half_q;
    control.done = half_q && centre_slot == GAP_SLOT;
    control.parity = centre_parity;
    control.bank = centre_bank;
    control.eta = ETA_W'({centre_slot, 4'b0}) + ETA_OFFSET;
  end

  // Covered towers
  // Row a of the sent seeds is row c - 3 + a, and a tower of row c - 2 + d is covered from rows d to d + 2.
  logic [HISTORY-1:0][MAX_COLUMNS-1:0] sent_column;
  logic [HISTORY-1:0][SPAN+1:0] sent_near;
  logic [NEAR-1:0][SPAN-1:0] covered;

  always_comb begin
    for (int unsigned a = 0; a < HISTORY; a++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      history_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      entry = history_q[HISTORY-1-a];
      sent_column[a] = '0;
      if (entry.parity == centre_parity) begin
        sent_column[a][HALO-COVER_HALO+:N_CORE+2*COVER_HALO] = entry.sent;
      end
      for (int unsigned n = 0; n < SPAN + 2; n++) begin
        sent_near[a][n] = half_q ? sent_column[a][FIRST_COLUMN-1+POSITIONS+n] : sent_column[a][FIRST_COLUMN-1+n];
      end
    end
    for (int unsigned d = 0; d < NEAR; d++) begin
      for (int unsigned m = 0; m < SPAN; m++) begin
        covered[d][m] = 1'b0;
        for (int unsigned a = d; a < d + 3; a++) begin
          covered[d][m] = covered[d][m] || |sent_near[a][m+:3];
        end
      end
    end
  end

  // Residuals of rows c - 2 to c + 2
  logic [NEAR-1:0] row_ok;
  logic [NEAR-1:0][SPAN-1:0][ET_W-1:0] ecal;
  logic [NEAR-1:0][SPAN-1:0][ET_W-1:0] hcal;
  logic [NEAR-1:0][SPAN-1:0][TOTAL_W-1:0] residual;
  logic [NEAR-1:0][SPAN-1:0] residual_sat;

  always_comb begin
    for (int unsigned d = 0; d < NEAR; d++) begin
      int unsigned r;
      r = CENTRE + RADIUS - d;
      row_ok[d] = window.rows[r].live && window.rows[r].parity == centre_parity;
      for (int unsigned m = 0; m < SPAN; m++) begin
        dpf_calo_tower_t tower;
        tower = half_q ? window.rows[r].towers[FIRST_COLUMN+POSITIONS+m] : window.rows[r].towers[FIRST_COLUMN+m];
        ecal[d][m] = row_ok[d] ? tower.ecal : '0;
        hcal[d][m] = row_ok[d] ? tower.hcal : '0;
        residual[d][m] = TOTAL_W'(hcal[d][m]) + (covered[d][m] ? '0 : TOTAL_W'(ecal[d][m]));
        residual_sat[d][m] = row_ok[d] && (tower.sat_h || (!covered[d][m] && tower.sat_e));
      end
    end
  end

  control_t control_q1;
  logic [NEAR-1:0][SPAN-1:0][TOTAL_W-1:0] residual_q1;
  logic [NEAR-1:0][SPAN-1:0] residual_sat_q1;

  always_ff @(posedge clk) begin
    if (rst) begin
      control_q1.valid <= 1'b0;
    end else begin
      control_q1.valid <= control.valid;
    end
    control_q1.half <= control.half;
    control_q1.done <= control.done;
    control_q1.parity <= control.parity;
    control_q1.bank <= control.bank;
    control_q1.eta <= control.eta;
    residual_q1 <= residual;
    residual_sat_q1 <= residual_sat;
  end

  // Seeds, R3 and shifts
  logic [TOTAL_W-1:0] seed_thr;
  logic [POSITIONS-1:0] seed;
  logic [POSITIONS-1:0][SUM3_W-1:0] residual3;
  logic [POSITIONS-1:0] sat3;
  shift_t [POSITIONS-1:0] shift;

  assign seed_thr = cfg.bank[control_q1.bank].had_seed_thr;

  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      logic [TOTAL_W-1:0] value;
      value   = residual_q1[RADIUS][p+RADIUS];
      seed[p] = value >= seed_thr;
      for (int unsigned d = 0; d < NEAR; d++) begin
        for (int unsigned k = 0; k < NEAR; k++) begin
          if (d < RADIUS || (d == RADIUS && k < RADIUS)) begin
            seed[p] = seed[p] && value > residual_q1[d][p+k];
          end else if (d != RADIUS || k != RADIUS) begin
            seed[p] = seed[p] && value >= residual_q1[d][p+k];
          end
        end
      end

      residual3[p] = '0;
      sat3[p] = 1'b0;
      for (int unsigned d = RADIUS - 1; d <= RADIUS + 1; d++) begin
        for (int unsigned k = RADIUS - 1; k <= RADIUS + 1; k++) begin
          residual3[p] = residual3[p] + SUM3_W'(residual_q1[d][p+k]);
          sat3[p] = sat3[p] || residual_sat_q1[d][p+k];
        end
      end

      shift[p].eta_up   = residual_q1[RADIUS+1][p+RADIUS] > residual_q1[RADIUS-1][p+RADIUS];
      shift[p].eta_down = residual_q1[RADIUS+1][p+RADIUS] < residual_q1[RADIUS-1][p+RADIUS];
      shift[p].phi_up   = residual_q1[RADIUS][p+RADIUS+1] > residual_q1[RADIUS][p+RADIUS-1];
      shift[p].phi_down = residual_q1[RADIUS][p+RADIUS+1] < residual_q1[RADIUS][p+RADIUS-1];
    end
  end

  control_t control_q2;
  logic [POSITIONS-1:0] seed_q2;
  logic [POSITIONS-1:0][SUM3_W-1:0] residual3_q2;
  logic [POSITIONS-1:0] sat3_q2;
  shift_t [POSITIONS-1:0] shift_q2;

  always_ff @(posedge clk) begin
    if (rst) begin
      control_q2.valid <= 1'b0;
    end else begin
      control_q2.valid <= control_q1.valid;
    end
    control_q2.half <= control_q1.half;
    control_q2.done <= control_q1.done;
    control_q2.parity <= control_q1.parity;
    control_q2.bank <= control_q1.bank;
    control_q2.eta <= control_q1.eta;
    seed_q2 <= seed;
    residual3_q2 <= residual3;
    sat3_q2 <= sat3;
    shift_q2 <= shift;
  end

  // Cluster words
  logic [RING_W-1:0] sector_tower;
  logic [POSITIONS-1:0][63:0] word;

  assign sector_tower = cfg.bank[control_q2.bank].sector_tower;

  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      logic [ ETA_W-1:0] eta;
      logic [ PHI_W-1:0] phi;
      logic [RING_W-1:0] ring_tower;

      eta = control_q2.eta;
      if (shift_q2[p].eta_up) eta = eta + STEP_UP;
      if (shift_q2[p].eta_down) eta = eta + STEP_DOWN;
      ring_tower = sector_tower + RING_W'(p) + (control_q2.half ? RING_W'(POSITIONS) : '0);
      phi = {ring_tower, 4'(TOWER_SIZE / 2)};
      if (shift_q2[p].phi_up) phi = phi + STEP_UP;
      if (shift_q2[p].phi_down) phi = phi + STEP_DOWN;

      word[p] = '0;
      word[p][OBJ_PT_LSB+:PT_W] = sat3_q2[p] ? '1 : PT_W'({residual3_q2[p], 1'b0});
      word[p][OBJ_ETA_LSB+:ETA_W] = eta;
      word[p][OBJ_PHI_LSB+:PHI_W] = phi;
      word[p][OBJ_QUAL_LSB+Q_SATURATED] = sat3_q2[p];
    end
  end

  logic [POSITIONS-1:0] push_valid_q;
  logic [POSITIONS-1:0][63:0] push_word_q;
  logic push_done_q;
  logic push_parity_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      push_valid_q <= '0;
      push_done_q  <= 1'b0;
    end else begin
      push_valid_q <= control_q2.valid ? seed_q2 : '0;
      push_done_q  <= control_q2.valid && control_q2.done;
    end
    push_word_q   <= word;
    push_parity_q <= control_q2.parity;
  end

  assign push_valid  = push_valid_q;
  assign push_word   = push_word_q;
  assign push_done   = push_done_q;
  assign push_parity = push_parity_q;

endmodule
