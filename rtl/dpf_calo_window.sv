// The last 15 row slots, newest in rows[0], shifted once per slot
module dpf_calo_window
  import dpf_calo_pkg::*;
(
    input logic clk,
    input logic rst,

    dpf_calo_row_if.sink rows,
    dpf_calo_window_if.source window
);

  logic shift_q;
  dpf_calo_row_t [WINDOW_ROWS-1:0] rows_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      shift_q <= 1'b0;
      rows_q  <= '0;
    end else begin
      shift_q <= rows.valid;
      if (rows.valid) begin
        rows_q <= {rows_q[WINDOW_ROWS-2:0], rows.row};
      end
    end
  end

  assign window.shift = shift_q;
  assign window.rows  = rows_q;

endmodule
