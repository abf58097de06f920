// RAM with one write port and one read port with registered read data
//
// Simulation and small sizes use a plain array. The layout flow defines DPF_ASAP7_MACROS, and a 128 x 64 RAM then
// becomes the platform's 1R1W register file. A read of the address written in the same cycle is undefined, so the
// users never do it.
module dpf_ram_1r1w #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,

    input logic write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [WIDTH-1:0] write_data,

    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

`ifdef DPF_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH == 64) && (DEPTH == 128);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef DPF_ASAP7_MACROS
    fakeregfile_128x64 u_regfile (
        .rclk(clk),
        .wclk(clk),
        .ren_in(read_enable),
        .wen_in(write_enable),
        .raddr_in(read_address),
        .waddr_in(write_address),
        .wdata_in(write_data),
        .wmask_in({WIDTH{1'b1}}),
        .rdata_out(read_data)
    );
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem[write_address] <= write_data;
      end
      if (read_enable) begin
        read_data <= mem[read_address];
      end
    end
  end

endmodule
