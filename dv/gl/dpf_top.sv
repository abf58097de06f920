// Gate-level shell: the top-level testbench's dpf_top around the synthesized netlist dpf_top_netlist
module dpf_top #(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    parameter int unsigned ORBIT_BX = 3564,

    // Build of the netlist, defined by the gate-level runner
    parameter int unsigned NETLIST_REGIONS = `DPF_NETLIST_REGIONS,
    parameter int unsigned NETLIST_TRK = `DPF_NETLIST_TRK,
    parameter int unsigned NETLIST_ORBIT_BX = `DPF_NETLIST_ORBIT_BX
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic bx_marker,
    input logic orbit_marker,

    input logic [4:0] link_valid,
    input logic [4:0] link_eoe,
    input logic [4:0][63:0] link_data,

    output logic out_valid,
    output logic out_first,
    output logic out_last,
    output logic [63:0] out_data,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq
);

  // The netlist has no parameters, so a test of another build must not run on it
  if (N_REGIONS != NETLIST_REGIONS || N_TRK != NETLIST_TRK || ORBIT_BX != NETLIST_ORBIT_BX ||
      N_HAD != 16 || N_EM != 12 || N_MU != 4) begin : gen_build_check
    $error("dpf_top: the testbench build differs from the netlist build");
  end

  dpf_top_netlist u_netlist (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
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
