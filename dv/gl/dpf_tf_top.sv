// Gate-level shell: the track finder testbench's dpf_tf_top around the synthesized netlist dpf_tf_top_netlist
module dpf_tf_top
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned N_STUBS = 64,
    parameter int unsigned ORBIT_BX = 3564,

    // Build of the netlist, defined by the gate-level runner
    parameter int unsigned NETLIST_QPT = `DPF_NETLIST_QPT,
    parameter int unsigned NETLIST_PHI = `DPF_NETLIST_PHI,
    parameter int unsigned NETLIST_STUBS = `DPF_NETLIST_STUBS,
    parameter int unsigned NETLIST_ORBIT_BX = `DPF_NETLIST_ORBIT_BX
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic bx_marker,
    input logic orbit_marker,

    input logic [N_LAYERS-1:0] link_valid,
    input logic [N_LAYERS-1:0] link_eoe,
    input logic [N_LAYERS-1:0][63:0] link_data,

    output logic [N_LANES-1:0] out_valid,
    output logic [N_LANES-1:0] out_eoe,
    output logic [N_LANES-1:0][63:0] out_data,

    output logic status_valid,
    output dpf_tf_status_t status,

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

    output logic irq
);

  // The netlist has no parameters, so a test of another build must not run on it
  if (N_QPT != NETLIST_QPT || N_PHI != NETLIST_PHI || N_STUBS != NETLIST_STUBS ||
      ORBIT_BX != NETLIST_ORBIT_BX) begin : gen_build_check
    $error("dpf_tf_top: the testbench build differs from the netlist build");
  end

  dpf_tf_top_netlist u_netlist (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .out_valid(out_valid),
      .out_eoe(out_eoe),
      .out_data(out_data),
      .status_valid(status_valid),
      .status(status),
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
      .irq(irq)
  );

endmodule
