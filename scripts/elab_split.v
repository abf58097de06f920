// Yosys techmap for the elaboration check: cuts wide multiplexers and buffers into 64-bit slices
(* techmap_celltype = "$mux $bwmux $buf" *)
module elab_split (
    A,
    B,
    S,
    Y
);
  parameter _TECHMAP_CELLTYPE_ = "";
  parameter WIDTH = 1;
  localparam SLICE = 64;
  localparam S_WIDTH = _TECHMAP_CELLTYPE_ == "$bwmux" ? WIDTH : 1;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input [S_WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  genvar i;
  generate
    if (WIDTH <= SLICE) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_split
      for (i = 0; i < WIDTH; i = i + SLICE) begin : g_slice
        localparam W = WIDTH - i < SLICE ? WIDTH - i : SLICE;
        if (_TECHMAP_CELLTYPE_ == "$mux") begin : g_mux
          \$mux #(
              .WIDTH(W)
          ) u_slice (
              .A(A[i+:W]),
              .B(B[i+:W]),
              .S(S),
              .Y(Y[i+:W])
          );
        end else if (_TECHMAP_CELLTYPE_ == "$bwmux") begin : g_bwmux
          \$bwmux #(
              .WIDTH(W)
          ) u_slice (
              .A(A[i+:W]),
              .B(B[i+:W]),
              .S(S[i+:W]),
              .Y(Y[i+:W])
          );
        end else begin : g_buf
          \$buf #(
              .WIDTH(W)
          ) u_slice (
              .A(A[i+:W]),
              .Y(Y[i+:W])
          );
        end
      end
    end
  endgenerate
endmodule
