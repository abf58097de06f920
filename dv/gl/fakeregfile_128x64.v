// Simulation model of the platform's 128 x 64 register file macro, with the ports of its Liberty file
module fakeregfile_128x64 (
    rclk,
    wclk,
    ren_in,
    wen_in,
    raddr_in,
    waddr_in,
    wdata_in,
    wmask_in,
    rdata_out
);
  input rclk;
  input wclk;
  input ren_in;
  input wen_in;
  input [6:0] raddr_in;
  input [6:0] waddr_in;
  input [63:0] wdata_in;
  input [63:0] wmask_in;
  output reg [63:0] rdata_out;

  reg [63:0] mem[0:127];
  integer word;

  // An unknown enable or address spoils what it may have written, so the X checks see it. Two-state
  // simulators never take these branches.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && ^waddr_in === 1'bx) begin
      for (word = 0; word < 128; word = word + 1) begin
        mem[word] <= 64'bx;
      end
    end else if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= 64'bx;
    end
  end

  // Read data registered on the read clock and held while ren_in is low
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 64'bx;
    end
  end
endmodule
