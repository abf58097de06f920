// Hand-made netlist of 16 ASAP7 flops, used to see whether a unit library takes random initial values
module dpf_gl_probe (
    clk,
    d,
    q
);
  input clk;
  input [15:0] d;
  output [15:0] q;
  wire [7:0] qn;

  DFFHQNx1_ASAP7_75t_R flop_0 (
      .CLK(clk),
      .D(d[0]),
      .QN(qn[0])
  );
  INVx1_ASAP7_75t_R invert_0 (
      .A(qn[0]),
      .Y(q[0])
  );
  DFFHQNx1_ASAP7_75t_R flop_1 (
      .CLK(clk),
      .D(d[1]),
      .QN(qn[1])
  );
  INVx1_ASAP7_75t_R invert_1 (
      .A(qn[1]),
      .Y(q[1])
  );
  DFFHQNx1_ASAP7_75t_R flop_2 (
      .CLK(clk),
      .D(d[2]),
      .QN(qn[2])
  );
  INVx1_ASAP7_75t_R invert_2 (
      .A(qn[2]),
      .Y(q[2])
  );
  DFFHQNx1_ASAP7_75t_R flop_3 (
      .CLK(clk),
      .D(d[3]),
      .QN(qn[3])
  );
  INVx1_ASAP7_75t_R invert_3 (
      .A(qn[3]),
      .Y(q[3])
  );
  DFFHQNx1_ASAP7_75t_R flop_4 (
      .CLK(clk),
      .D(d[4]),
      .QN(qn[4])
  );
  INVx1_ASAP7_75t_R invert_4 (
      .A(qn[4]),
      .Y(q[4])
  );
  DFFHQNx1_ASAP7_75t_R flop_5 (
      .CLK(clk),
      .D(d[5]),
      .QN(qn[5])
  );
  INVx1_ASAP7_75t_R invert_5 (
      .A(qn[5]),
      .Y(q[5])
  );
  DFFHQNx1_ASAP7_75t_R flop_6 (
      .CLK(clk),
      .D(d[6]),
      .QN(qn[6])
  );
  INVx1_ASAP7_75t_R invert_6 (
      .A(qn[6]),
      .Y(q[6])
  );
  DFFHQNx1_ASAP7_75t_R flop_7 (
      .CLK(clk),
      .D(d[7]),
      .QN(qn[7])
  );
  INVx1_ASAP7_75t_R invert_7 (
      .A(qn[7]),
      .Y(q[7])
  );
  DFFHQx4_ASAP7_75t_R flop_8 (
      .CLK(clk),
      .D(d[8]),
      .Q(q[8])
  );
  DFFHQx4_ASAP7_75t_R flop_9 (
      .CLK(clk),
      .D(d[9]),
      .Q(q[9])
  );
  DFFHQx4_ASAP7_75t_R flop_10 (
      .CLK(clk),
      .D(d[10]),
      .Q(q[10])
  );
  DFFHQx4_ASAP7_75t_R flop_11 (
      .CLK(clk),
      .D(d[11]),
      .Q(q[11])
  );
  DFFHQx4_ASAP7_75t_R flop_12 (
      .CLK(clk),
      .D(d[12]),
      .Q(q[12])
  );
  DFFHQx4_ASAP7_75t_R flop_13 (
      .CLK(clk),
      .D(d[13]),
      .Q(q[13])
  );
  DFFHQx4_ASAP7_75t_R flop_14 (
      .CLK(clk),
      .D(d[14]),
      .Q(q[14])
  );
  DFFHQx4_ASAP7_75t_R flop_15 (
      .CLK(clk),
      .D(d[15]),
      .Q(q[15])
  );
endmodule
