module cmb_spare_rows #(
    parameter int unsigned WIDTH = 72
) (
    input  logic                    clk_i,
    input  logic                    we_i,
    input  logic                    sel_i,
    input  logic [WIDTH:0]          wdata_i,
    output logic [    1:0][WIDTH:0] rows_o
);

  // not reset: the rows keep their contents through rst_ni and stay unused
  // until a remap entry names them
  logic [1:0][WIDTH:0] rows_q;

  // simulation may force single bits of rows_q to model cell defects, which
  // lint takes for a second driver
  /* verilator lint_off MULTIDRIVEN */
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      rows_q[sel_i] <= wdata_i;
    end
  end
  /* verilator lint_on MULTIDRIVEN */

  assign rows_o = rows_q;

endmodule
