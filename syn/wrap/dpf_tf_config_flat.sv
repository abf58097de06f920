// Flat-ported dpf_tf_config for synthesis
module dpf_tf_config_flat
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned N_STUBS = 64,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [TF_APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq,

    input logic tim_locked,
    input logic tim_slot_start,
    input logic tim_orbit_pre,
    input logic tim_marker_err,
    input logic id_learned,

    input logic status_valid,
    input dpf_tf_status_t status,
    input logic event_bank,

    output logic active_bank,
    output logic [EPOCH_W-1:0] epoch,
    output dpf_tf_cfg_t bank0,
    output dpf_tf_cfg_t bank1
);

  dpf_timing_if tim ();
  dpf_tf_cfg_if cfg ();

  // The configuration reads these four timing fields only
  assign tim.locked = tim_locked;
  assign tim.slot_start = tim_slot_start;
  assign tim.orbit_pre = tim_orbit_pre;
  assign tim.marker_err = tim_marker_err;

  assign bank0 = cfg.bank[0];
  assign bank1 = cfg.bank[1];

  dpf_tf_config #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI),
      .N_STUBS(N_STUBS),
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
      .tim(tim),
      .id_learned(id_learned),
      .status_valid(status_valid),
      .status(status),
      .event_bank(event_bank),
      .active_bank(active_bank),
      .epoch(epoch),
      .cfg(cfg)
  );

endmodule
