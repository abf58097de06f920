// Calorimeter trigger of one phi sector
module dpf_calo_top
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA = 32,
    parameter int unsigned N_CORE = 8,
    parameter int unsigned N_JETS = 12,
    parameter int unsigned OUT_DELAY = OUT_DELAY_DEFAULT,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic bx_marker,
    input logic orbit_marker,

    input logic [CALO_LINKS-1:0] link_valid,
    input logic [CALO_LINKS-1:0] link_eoe,
    input logic [CALO_LINKS-1:0][63:0] link_data,

    output logic [CALO_OUTS-1:0] out_valid,
    output logic [CALO_OUTS-1:0] out_eoe,
    output logic [CALO_OUTS-1:0][63:0] out_data,

    output logic status_valid,
    output dpf_calo_status_t status,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [CALO_APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq
);

  localparam logic [CALO_LINKS-1:0][HDR_TYPE_W-1:0] LINK_TYPES = {CALO_LINKS{TYPE_TOWER}};
  localparam int unsigned ID_VOTE = 3;

  // Build parameter ranges
  if (N_ETA < 16 || N_ETA > MAX_ETA || N_ETA % 2 != 0) begin : gen_eta_check
    $error("dpf_calo_top: N_ETA must be even and from 16 to 32");
  end
  if (N_CORE != 4 && N_CORE != MAX_CORE) begin : gen_core_check
    $error("dpf_calo_top: N_CORE must be 4 or 8");
  end
  if (N_JETS < 4 || N_JETS > 16) begin : gen_jets_check
    $error("dpf_calo_top: N_JETS must be from 4 to 16");
  end
  if (OUT_DELAY < OUT_DELAY_MIN || OUT_DELAY > OUT_DELAY_MAX) begin : gen_delay_check
    $error("dpf_calo_top: OUT_DELAY must be from %0d to %0d", OUT_DELAY_MIN, OUT_DELAY_MAX);
  end
  if (ORBIT_BX % SLOT_BX != 0 || ORBIT_BX < 6 * SLOT_BX || ORBIT_BX >= 2 ** BX_W) begin : gen_orbit_check
    $error("dpf_calo_top: ORBIT_BX must be a multiple of 6 from 36 to 4092");
  end

  dpf_timing_if tim_bus ();
  dpf_lane_if #(.LINKS(CALO_LINKS)) lane_bus ();
  dpf_calo_cfg_if cfg_bus ();
  dpf_calo_row_if row_bus ();
  dpf_calo_window_if window_bus ();
  dpf_calo_cluster_if em_bus ();
  dpf_calo_cluster_if had_bus ();
  dpf_calo_jets_if jets_bus ();

  logic active_bank;
  logic [EPOCH_W-1:0] epoch;
  logic id_learned;
  logic frame_start;
  logic [63:0] frame_header;
  logic event_bank;

  dpf_timing #(
      .ORBIT_BX(ORBIT_BX)
  ) u_timing (
      .clk(clk),
      .rst(rst_core),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .active_bank(active_bank),
      .epoch(epoch),
      .tim(tim_bus)
  );

  dpf_event_builder #(
      .LINKS(CALO_LINKS),
      .LINK_TYPES(LINK_TYPES),
      .VOTE(ID_VOTE)
  ) u_event_builder (
      .clk(clk),
      .rst(rst_core),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .tim(tim_bus),
      .lanes(lane_bus),
      .id_learned(id_learned)
  );

  // Towers and the row window
  dpf_calo_towers #(
      .N_ETA (N_ETA),
      .N_CORE(N_CORE)
  ) u_towers (
      .clk  (clk),
      .rst  (rst_core),
      .lanes(lane_bus),
      .cfg  (cfg_bus),
      .rows (row_bus)
  );

  dpf_calo_window u_window (
      .clk(clk),
      .rst(rst_core),
      .rows(row_bus),
      .window(window_bus)
  );

  // Finders
  dpf_calo_clusters #(
      .N_ETA (N_ETA),
      .N_CORE(N_CORE)
  ) u_clusters (
      .clk(clk),
      .rst(rst_core),
      .window(window_bus),
      .cfg(cfg_bus),
      .em(em_bus),
      .had(had_bus)
  );

  dpf_calo_jets #(
      .N_ETA (N_ETA),
      .N_CORE(N_CORE),
      .N_JETS(N_JETS)
  ) u_jets (
      .clk(clk),
      .rst(rst_core),
      .window(window_bus),
      .cfg(cfg_bus),
      .jets(jets_bus)
  );

  // Output links
  dpf_calo_out_lane #(
      .TYPE(TYPE_HAD)
  ) u_out_had (
      .clk(clk),
      .rst(rst_core),
      .word_valid(had_bus.valid),
      .word(had_bus.word),
      .done(had_bus.done),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .out_valid(out_valid[OUT_HAD]),
      .out_eoe(out_eoe[OUT_HAD]),
      .out_data(out_data[OUT_HAD])
  );

  dpf_calo_out_lane #(
      .TYPE(TYPE_EM)
  ) u_out_em (
      .clk(clk),
      .rst(rst_core),
      .word_valid(em_bus.valid),
      .word(em_bus.word),
      .done(em_bus.done),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .out_valid(out_valid[OUT_EM]),
      .out_eoe(out_eoe[OUT_EM]),
      .out_data(out_data[OUT_EM])
  );

  dpf_calo_out_lane #(
      .TYPE(TYPE_JET)
  ) u_out_jet (
      .clk(clk),
      .rst(rst_core),
      .word_valid(jets_bus.valid),
      .word(jets_bus.word),
      .done(jets_bus.done),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .out_valid(out_valid[OUT_JET]),
      .out_eoe(out_eoe[OUT_JET]),
      .out_data(out_data[OUT_JET])
  );

  dpf_calo_status #(
      .OUT_DELAY(OUT_DELAY)
  ) u_status (
      .clk(clk),
      .rst(rst_core),
      .tim(tim_bus),
      .lanes(lane_bus),
      .rows(row_bus),
      .em(em_bus),
      .had(had_bus),
      .jets(jets_bus),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .status_valid(status_valid),
      .status(status),
      .event_bank(event_bank)
  );

  dpf_calo_config #(
      .N_ETA(N_ETA),
      .N_CORE(N_CORE),
      .N_JETS(N_JETS),
      .OUT_DELAY(OUT_DELAY),
      .ORBIT_BX(ORBIT_BX)
  ) u_config (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .tim(tim_bus),
      .id_learned(id_learned),
      .status_valid(status_valid),
      .status(status),
      .event_bank(event_bank),
      .active_bank(active_bank),
      .epoch(epoch),
      .cfg(cfg_bus)
  );

endmodule
