// EM cluster finder on the window centre rows[EM_LAG].
// A centre row is taken in two passes over the core and three halo columns on each side, the lower half in the shift
// cycle and the upper half in the next, and each pass runs through four stages: seeds and column sums, the 3 x 3 and
// 5 x 5 sums, the H/E and isolation products, then the compares and the words. Only core seeds are sent and counted.
// The seeds passing H/E in all of these columns go on to the hadronic finder, because a cluster sent by the next
// sector also takes its ECAL out of our residual. The pass of the gap slot closes the event.
module dpf_calo_em_finder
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

    output logic [N_CORE/2-1:0] push_valid,
    output logic [N_CORE/2-1:0][63:0] push_word,
    output logic push_done,
    output logic [CLUSTER_COUNT_W-1:0] push_failed,
    output logic push_parity,

    output logic sent_valid,
    output logic [N_CORE+2*COVER_HALO-1:0] sent,
    output logic [ROW_SLOT_W-1:0] sent_slot,
    output logic sent_parity
);

  localparam int unsigned POSITIONS = N_CORE / 2 + COVER_HALO;
  localparam int unsigned CORE_POSITIONS = N_CORE / 2;
  localparam int unsigned RADIUS = CLUSTER_RADIUS;
  localparam int unsigned NEAR = 2 * RADIUS + 1;
  localparam int unsigned SPAN = POSITIONS + 2 * RADIUS;
  localparam int unsigned FIRST_COLUMN = HALO - COVER_HALO - RADIUS;
  localparam int unsigned COLUMN3_W = ET_W + 2;
  localparam int unsigned COLUMN5_W = TOTAL_W + 3;
  localparam int unsigned PRODUCT_W = FRACTION_W + SUM3_W;
  localparam int unsigned COMPARE_W = PRODUCT_W + 1;
  localparam int unsigned FAIL_W = $clog2(CORE_POSITIONS + 1);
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
    logic [ROW_SLOT_W-1:0] slot;
    logic [ETA_W-1:0] eta;
  } control_t;

  // Position shift flags: up when the later neighbour is larger, down when the earlier one is
  typedef struct packed {
    logic eta_up;
    logic eta_down;
    logic phi_up;
    logic phi_down;
  } shift_t;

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

  assign centre_parity = window.rows[EM_LAG].parity;
  assign centre_bank   = window.rows[EM_LAG].bank;
  assign centre_slot   = window.rows[EM_LAG].slot;

  always_comb begin
    control.valid = window.shift || half_q;
    control.half = half_q;
    control.done = half_q && centre_slot == GAP_SLOT;
    control.parity = centre_parity;
    control.bank = centre_bank;
    control.slot = centre_slot;
    control.eta = ETA_W'({centre_slot, 4'b0}) + ETA_OFFSET;
  end

  // Rows c - 2 to c + 2 of the pass columns
  // Rows of another event and rows outside the grid read as zero.
  logic [NEAR-1:0] row_ok;
  logic [NEAR-1:0][SPAN-1:0][ET_W-1:0] ecal;
  logic [NEAR-1:0][SPAN-1:0][ET_W-1:0] hcal;
  logic [NEAR-1:0][SPAN-1:0] sat_e;

  always_comb begin
    for (int unsigned d = 0; d < NEAR; d++) begin
      int unsigned r;
      r = EM_LAG + RADIUS - d;
      row_ok[d] = window.rows[r].live && window.rows[r].parity == centre_parity;
      for (int unsigned m = 0; m < SPAN; m++) begin
        // HCAL saturation plays no part in EM clusters
        /* verilator lint_off UNUSEDSIGNAL */
        dpf_calo_tower_t tower;
        /* verilator lint_on UNUSEDSIGNAL */
        tower = half_q ? window.rows[r].towers[FIRST_COLUMN+POSITIONS+m] : window.rows[r].towers[FIRST_COLUMN+m];
        ecal[d][m] = row_ok[d] ? tower.ecal : '0;
        hcal[d][m] = row_ok[d] ? tower.hcal : '0;
        sat_e[d][m] = row_ok[d] && tower.sat_e;
      end
    end
  end

  // Stage 1: seeds, column sums and shifts
  logic [ET_W-1:0] seed_thr;
  logic [POSITIONS-1:0] seed;
  logic [POSITIONS+1:0][COLUMN3_W-1:0] ecal3_column;
  logic [POSITIONS+1:0][COLUMN3_W-1:0] hcal3_column;
  logic [POSITIONS+1:0] sat3_column;
  logic [SPAN-1:0][COLUMN5_W-1:0] total5_column;
  shift_t [POSITIONS-1:0] shift;

  assign seed_thr = cfg.bank[centre_bank].em_seed_thr;

  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      logic [ET_W-1:0] value;
      value   = ecal[RADIUS][p+RADIUS];
      seed[p] = value >= seed_thr;
      for (int unsigned d = 0; d < NEAR; d++) begin
        for (int unsigned k = 0; k < NEAR; k++) begin
          if (d < RADIUS || (d == RADIUS && k < RADIUS)) begin
            seed[p] = seed[p] && value > ecal[d][p+k];
          end else if (d != RADIUS || k != RADIUS) begin
            seed[p] = seed[p] && value >= ecal[d][p+k];
          end
        end
      end
      shift[p].eta_up   = ecal[RADIUS+1][p+RADIUS] > ecal[RADIUS-1][p+RADIUS];
      shift[p].eta_down = ecal[RADIUS+1][p+RADIUS] < ecal[RADIUS-1][p+RADIUS];
      shift[p].phi_up   = ecal[RADIUS][p+RADIUS+1] > ecal[RADIUS][p+RADIUS-1];
      shift[p].phi_down = ecal[RADIUS][p+RADIUS+1] < ecal[RADIUS][p+RADIUS-1];
    end

    for (int unsigned k = 0; k < POSITIONS + 2; k++) begin
      ecal3_column[k] = '0;
      hcal3_column[k] = '0;
      sat3_column[k]  = 1'b0;
      for (int unsigned d = RADIUS - 1; d <= RADIUS + 1; d++) begin
        ecal3_column[k] = ecal3_column[k] + COLUMN3_W'(ecal[d][k+1]);
        hcal3_column[k] = hcal3_column[k] + COLUMN3_W'(hcal[d][k+1]);
        sat3_column[k]  = sat3_column[k] || sat_e[d][k+1];
      end
    end

    for (int unsigned m = 0; m < SPAN; m++) begin
      total5_column[m] = '0;
      for (int unsigned d = 0; d < NEAR; d++) begin
        total5_column[m] = total5_column[m] + COLUMN5_W'(ecal[d][m]) + COLUMN5_W'(hcal[d][m]);
      end
    end
  end

  control_t control_q1;
  logic [POSITIONS-1:0] seed_q1;
  shift_t [POSITIONS-1:0] shift_q1;
  logic [POSITIONS+1:0][COLUMN3_W-1:0] ecal3_column_q;
  logic [POSITIONS+1:0][COLUMN3_W-1:0] hcal3_column_q;
  logic [POSITIONS+1:0] sat3_column_q;
  logic [SPAN-1:0][COLUMN5_W-1:0] total5_column_q;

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
    control_q1.slot <= control.slot;
    control_q1.eta <= control.eta;
    seed_q1 <= seed;
    shift_q1 <= shift;
    ecal3_column_q <= ecal3_column;
    hcal3_column_q <= hcal3_column;
    sat3_column_q <= sat3_column;
    total5_column_q <= total5_column;
  end

  // Stage 2: E3, H3 and T5 of each position
  control_t control_q2;
  logic [POSITIONS-1:0] seed_q2;
  shift_t [POSITIONS-1:0] shift_q2;
  logic [POSITIONS-1:0][SUM3_W-1:0] ecal3_q2;
  logic [POSITIONS-1:0][SUM3_W-1:0] hcal3_q2;
  logic [POSITIONS-1:0] sat3_q2;
  logic [POSITIONS-1:0][SUM5_W-1:0] total5_q2;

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
    control_q2.slot <= control_q1.slot;
    control_q2.eta <= control_q1.eta;
    seed_q2 <= seed_q1;
    shift_q2 <= shift_q1;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      logic [SUM3_W-1:0] ecal3;
      logic [SUM3_W-1:0] hcal3;
      logic [SUM5_W-1:0] total5;
      ecal3  = '0;
      hcal3  = '0;
      total5 = '0;
      for (int unsigned k = 0; k < 3; k++) begin
        ecal3 = ecal3 + SUM3_W'(ecal3_column_q[p+k]);
        hcal3 = hcal3 + SUM3_W'(hcal3_column_q[p+k]);
      end
      for (int unsigned k = 0; k < NEAR; k++) begin
        total5 = total5 + SUM5_W'(total5_column_q[p+k]);
      end
      ecal3_q2[p]  <= ecal3;
      hcal3_q2[p]  <= hcal3;
      sat3_q2[p]   <= |sat3_column_q[p+:3];
      total5_q2[p] <= total5;
    end
  end

  // Stage 3: products of the H/E and isolation limits
  control_t control_q3;
  logic [POSITIONS-1:0] seed_q3;
  shift_t [POSITIONS-1:0] shift_q3;
  logic [POSITIONS-1:0][SUM3_W-1:0] ecal3_q3;
  logic [POSITIONS-1:0][SUM3_W-1:0] hcal3_q3;
  logic [POSITIONS-1:0] sat3_q3;
  logic [POSITIONS-1:0][SUM5_W-1:0] halo_q3;
  logic [POSITIONS-1:0][PRODUCT_W-1:0] hoe_limit_q3;
  logic [POSITIONS-1:0][PRODUCT_W-1:0] iso_limit_q3;
  logic [FRACTION_W-1:0] hoe_max;
  logic [FRACTION_W-1:0] iso_max;

  assign hoe_max = cfg.bank[control_q2.bank].hoe_max;
  assign iso_max = cfg.bank[control_q2.bank].iso_max;

  always_ff @(posedge clk) begin
    if (rst) begin
      control_q3.valid <= 1'b0;
    end else begin
      control_q3.valid <= control_q2.valid;
    end
    control_q3.half <= control_q2.half;
    control_q3.done <= control_q2.done;
    control_q3.parity <= control_q2.parity;
    control_q3.bank <= control_q2.bank;
    control_q3.slot <= control_q2.slot;
    control_q3.eta <= control_q2.eta;
    seed_q3 <= seed_q2;
    shift_q3 <= shift_q2;
    ecal3_q3 <= ecal3_q2;
    hcal3_q3 <= hcal3_q2;
    sat3_q3 <= sat3_q2;
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      halo_q3[p] <= total5_q2[p] - SUM5_W'(ecal3_q2[p]);
      hoe_limit_q3[p] <= PRODUCT_W'(hoe_max) * PRODUCT_W'(ecal3_q2[p]);
      iso_limit_q3[p] <= PRODUCT_W'(iso_max) * PRODUCT_W'(ecal3_q2[p]);
    end
  end

  // Stage 4: H/E, isolation and the cluster words
  // Core position i of a pass is position i + COVER_HALO of the lower pass and position i of the upper one.
  logic [RING_W-1:0] sector_tower;
  logic [POSITIONS-1:0] passed;
  logic [POSITIONS-1:0] sent_half;
  logic [CORE_POSITIONS-1:0] core_sent;
  logic [CORE_POSITIONS-1:0][63:0] word;
  logic [FAIL_W-1:0] fails;

  assign sector_tower = cfg.bank[control_q3.bank].sector_tower;

  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      passed[p] = (COMPARE_W'(hcal3_q3[p]) << 6) <= COMPARE_W'(hoe_limit_q3[p]);
      sent_half[p] = control_q3.valid && seed_q3[p] && passed[p];
    end

    fails = '0;
    for (int unsigned i = 0; i < CORE_POSITIONS; i++) begin
      int unsigned p;
      logic [ ETA_W-1:0] eta;
      logic [ PHI_W-1:0] phi;
      logic [RING_W-1:0] ring_tower;
      logic isolated;

      p = control_q3.half ? i : i + COVER_HALO;
      isolated = (COMPARE_W'(halo_q3[p]) << 6) <= COMPARE_W'(iso_limit_q3[p]);
      core_sent[i] = sent_half[p];
      fails = fails + FAIL_W'(control_q3.valid && seed_q3[p] && !passed[p]);

      eta = control_q3.eta;
      if (shift_q3[p].eta_up) eta = eta + STEP_UP;
      if (shift_q3[p].eta_down) eta = eta + STEP_DOWN;
      ring_tower = sector_tower + RING_W'(i) + (control_q3.half ? RING_W'(CORE_POSITIONS) : '0);
      phi = {ring_tower, 4'(TOWER_SIZE / 2)};
      if (shift_q3[p].phi_up) phi = phi + STEP_UP;
      if (shift_q3[p].phi_down) phi = phi + STEP_DOWN;

      word[i] = '0;
      word[i][OBJ_PT_LSB+:PT_W] = sat3_q3[p] ? '1 : PT_W'({ecal3_q3[p], 1'b0});
      word[i][OBJ_ETA_LSB+:ETA_W] = eta;
      word[i][OBJ_PHI_LSB+:PHI_W] = phi;
      word[i][OBJ_QUAL_LSB+Q_HOE] = 1'b1;
      word[i][OBJ_QUAL_LSB+Q_ISOLATED] = isolated;
      word[i][OBJ_QUAL_LSB+Q_SATURATED] = sat3_q3[p];
    end
  end

  // Queue push and the event's failed seeds
  logic [CORE_POSITIONS-1:0] push_valid_q;
  logic [CORE_POSITIONS-1:0][63:0] push_word_q;
  logic push_done_q;
  logic [CLUSTER_COUNT_W-1:0] push_failed_q;
  logic push_parity_q;
  logic [CLUSTER_COUNT_W-1:0] failed_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      push_valid_q <= '0;
      push_done_q <= 1'b0;
      failed_q <= '0;
    end else begin
      push_valid_q <= core_sent;
      push_done_q  <= control_q3.valid && control_q3.done;
      if (control_q3.valid && control_q3.done) begin
        failed_q <= '0;
      end else begin
        failed_q <= failed_q + CLUSTER_COUNT_W'(fails);
      end
    end
    push_word_q   <= word;
    push_failed_q <= failed_q + CLUSTER_COUNT_W'(fails);
    push_parity_q <= control_q3.parity;
  end

  assign push_valid  = push_valid_q;
  assign push_word   = push_word_q;
  assign push_done   = push_done_q;
  assign push_failed = push_failed_q;
  assign push_parity = push_parity_q;

  // Sent seeds of a whole row
  logic [POSITIONS-1:0] sent_low_q;
  logic sent_valid_q;
  logic [2*POSITIONS-1:0] sent_q;
  logic [ROW_SLOT_W-1:0] sent_slot_q;
  logic sent_parity_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      sent_valid_q <= 1'b0;
    end else begin
      sent_valid_q <= control_q3.valid && control_q3.half;
    end
    if (!control_q3.half) begin
      sent_low_q <= sent_half;
    end
    sent_q <= {sent_half, sent_low_q};
    sent_slot_q <= control_q3.slot;
    sent_parity_q <= control_q3.parity;
  end

  assign sent_valid  = sent_valid_q;
  assign sent        = sent_q;
  assign sent_slot   = sent_slot_q;
  assign sent_parity = sent_parity_q;

endmodule
