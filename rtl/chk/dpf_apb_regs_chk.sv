// APB protocol checks of the shared register file, bound into dpf_apb_regs
module dpf_apb_regs_chk (
    input logic clk,
    input logic rst_apb,

    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr
);

  // Every transfer takes exactly one wait state, and none completes in an APB reset.
  a_pready_reset :
  assert property (@(posedge clk) rst_apb |-> !pready);

  a_pready_wait :
  assert property (@(posedge clk) psel && penable && !$past(psel && penable) |-> !pready);

  a_pready_second :
  assert property (@(posedge clk) psel && penable && !pready && !rst_apb |=> pready || rst_apb);

  a_pready_access :
  assert property (@(posedge clk) pready |-> psel && penable && $past(psel && penable && !pready && !rst_apb));

  a_pslverr_access :
  assert property (@(posedge clk) pslverr && !rst_apb |-> pready);

endmodule

bind dpf_apb_regs dpf_apb_regs_chk u_apb_regs_chk (
    .clk(clk),
    .rst_apb(rst_apb),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr)
);
