// Primary vertex from the pT-weighted z0 histogram of the tracks on lanes 0 and 1.
// We accumulate the window sums themselves instead of the 64 bins. Every track adds its weight to each window
// that covers its bin, which gives the same sums without an adder tree after the event. A registered max tree
// then picks the peak, and the result is presented VERTEX_READY cycles after lanes.last.
module dpf_vertex
  import dpf_pkg::*;
(
    input logic clk,
    input logic rst,
    dpf_lane_if.sink lanes,
    dpf_cfg_if.sink cfg,
    dpf_vertex_if.source vertex
);

  localparam int unsigned BINS = 64;
  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned TRACKS = 2;
  localparam int unsigned SUM_W = PT_W + $clog2(TRACKS * MAX_LINK_OBJ);
  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned LEVELS = BIN_W;
  localparam int unsigned TIMER_W = $clog2(VERTEX_READY);

  // Weight stage
  logic weigh_first;
  logic weigh_last;
  logic [TRACKS-1:0][PT_W-1:0] weight;
  logic [TRACKS-1:0][BIN_W-1:0] bin;
  logic [WINDOW_W-1:0] window;
  logic [EVENT_ID_W-1:0] weigh_id;

  // Window mask stage
  logic mask_first;
  logic mask_last;
  logic [TRACKS-1:0][PT_W-1:0] mask_weight;
  logic [TRACKS-1:0][BINS-1:0] covered;
  logic [WINDOW_W-1:0] mask_window;
  logic [EVENT_ID_W-1:0] mask_id;

  // Accumulators
  logic [BINS-1:0][SUM_W-1:0] window_sum;
  logic nonzero;
  logic sum_done;
  logic [WINDOW_W-1:0] sum_window;
  logic [EVENT_ID_W-1:0] sum_id;

  // Max tree
  logic [SUM_W-1:0] peak_sum[LEVELS+1][BINS];
  logic [BIN_W-1:0] peak_bin[LEVELS+1][BINS];
  logic [LEVELS:0] tree_valid;
  logic tree_empty[LEVELS+1];
  logic [WINDOW_W-1:0] tree_window[LEVELS+1];
  logic [EVENT_ID_W-1:0] tree_id[LEVELS+1];

  logic [TIMER_W-1:0] timer;
  logic timer_run;
  logic signed [Z0_W-1:0] result_z0;
  logic result_empty;
  logic [EVENT_ID_W-1:0] result_id;

  // Track weights
  always_ff @(posedge clk) begin
    logic [PT_W-1:0] pt_min;
    logic [PT_W-1:0] pt_max;
    logic [QUAL_W-1:0] qual_min;
    logic [WINDOW_W-1:0] window_cfg;
    pt_min = cfg.bank[lanes.bank].vtx_pt_min;
    pt_max = cfg.bank[lanes.bank].vtx_pt_max;
    qual_min = cfg.bank[lanes.bank].vtx_qual_min;
    window_cfg = cfg.bank[lanes.bank].vtx_window;
    for (int t = 0; t < TRACKS; t++) begin
      logic [  PT_W-1:0] pt;
      logic [QUAL_W-1:0] qual;
      logic [  Z0_W-1:0] z0;
      pt   = lanes.word[t][OBJ_PT_LSB+:PT_W];
      qual = lanes.word[t][OBJ_QUAL_LSB+:QUAL_W];
      z0   = lanes.word[t][OBJ_Z0_LSB+:Z0_W];
      if (lanes.valid[t] && pt >= pt_min && qual >= qual_min) begin
        weight[t] <= pt < pt_max ? pt : pt_max;
      end else begin
        weight[t] <= '0;
      end
      bin[t] <= {~z0[Z0_W-1], z0[Z0_W-2-:BIN_W-1]};
    end
    window   <= window_cfg == '0 ? WINDOW_W'(1) : window_cfg;
    weigh_id <= lanes.event_id;
  end

  // Windows covering each bin
  always_ff @(posedge clk) begin
    for (int t = 0; t < TRACKS; t++) begin
      for (int b = 0; b < BINS; b++) begin
        covered[t][b] <= int'(bin[t]) >= b && int'(bin[t]) - b < int'(window);
      end
    end
    mask_weight <= weight;
    mask_window <= window;
    mask_id <= weigh_id;
  end

  // Window sums
  always_ff @(posedge clk) begin
    for (int b = 0; b < BINS; b++) begin
      logic [SUM_W-1:0] sum;
      sum = mask_first ? '0 : window_sum[b];
      for (int t = 0; t < TRACKS; t++) begin
        sum += covered[t][b] ? SUM_W'(mask_weight[t]) : '0;
      end
      window_sum[b] <= sum;
    end
    if (mask_last) begin
      sum_window <= mask_window;
      sum_id <= mask_id;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      nonzero <= 1'b0;
    end else begin
      nonzero <= (nonzero && !mask_first) || mask_weight != '0;
    end
  end

  // Event strobes through the stages
  always_ff @(posedge clk) begin
    if (rst) begin
      weigh_first <= 1'b0;
      weigh_last <= 1'b0;
      mask_first <= 1'b0;
      mask_last <= 1'b0;
      sum_done <= 1'b0;
    end else begin
      weigh_first <= lanes.first;
      weigh_last <= lanes.last;
      mask_first <= weigh_first;
      mask_last <= weigh_last;
      sum_done <= mask_last;
    end
  end

  // Peak search, lowest bin on ties
  // Windows that would run past bin 63 enter as zero, so they can never beat the window at bin 0.
  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      peak_sum[0][b] = b + int'(sum_window) <= BINS ? window_sum[b] : '0;
      peak_bin[0][b] = BIN_W'(b);
    end
    tree_valid[0] = sum_done;
    tree_empty[0] = !nonzero;
    tree_window[0] = sum_window;
    tree_id[0] = sum_id;
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned WIDTH = BINS >> level;

    always_ff @(posedge clk) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (peak_sum[level-1][2*b] >= peak_sum[level-1][2*b+1]) begin
          peak_sum[level][b] <= peak_sum[level-1][2*b];
          peak_bin[level][b] <= peak_bin[level-1][2*b];
        end else begin
          peak_sum[level][b] <= peak_sum[level-1][2*b+1];
          peak_bin[level][b] <= peak_bin[level-1][2*b+1];
        end
      end
      tree_empty[level] <= tree_empty[level-1];
      tree_window[level] <= tree_window[level-1];
      tree_id[level] <= tree_id[level-1];
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        tree_valid[level] <= 1'b0;
      end else begin
        tree_valid[level] <= tree_valid[level-1];
      end
    end
  end

  // Vertex position
  always_ff @(posedge clk) begin
    if (tree_valid[LEVELS]) begin
      result_empty <= tree_empty[LEVELS];
      result_z0 <= tree_empty[LEVELS] ? '0 :
          Z0_W'({peak_bin[LEVELS][0], 4'b0000}) + Z0_W'({tree_window[LEVELS], 3'b000}) - Z0_W'(512);
      result_id <= tree_id[LEVELS];
    end
  end

  // Presentation
  always_ff @(posedge clk) begin
    if (rst) begin
      timer_run <= 1'b0;
      timer <= '0;
    end else if (lanes.last) begin
      timer_run <= 1'b1;
      timer <= '0;
    end else if (timer_run) begin
      timer <= timer + 1'b1;
      if (timer == TIMER_W'(VERTEX_READY - 2)) begin
        timer_run <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      vertex.valid <= 1'b0;
      vertex.z0 <= '0;
      vertex.empty <= 1'b1;
      vertex.event_id <= '0;
    end else begin
      vertex.valid <= timer_run && timer == TIMER_W'(VERTEX_READY - 2);
      if (timer_run && timer == TIMER_W'(VERTEX_READY - 2)) begin
        vertex.z0 <= result_z0;
        vertex.empty <= result_empty;
        vertex.event_id <= result_id;
      end
    end
  end

endmodule
