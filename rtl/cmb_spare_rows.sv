module cmb_spare_rows #(
    parameter int unsigned WIDTH = 72
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    we_i,
    input  logic                    sel_i,
    input  logic [WIDTH:0]          wdata_i,
    output logic [    1:0][WIDTH:0] rows_o
);

  // write stage
  // a write lands one cycle after it is issued, which keeps the remap compare
  // off the row enables; a read selects the row in its return cycle, so it
  // sees every write issued before it
  logic           pend_we_q;
  logic           pend_sel_q;
  logic [WIDTH:0] pend_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_we_q <= 1'b0;
    end else begin
      pend_we_q <= we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pend_sel_q  <= sel_i;
    pend_data_q <= wdata_i;
  end

  // not reset: the rows keep their contents through rst_ni and stay unused
  // until a remap entry names them
  logic [1:0][WIDTH:0] rows_q;

  // simulation may force single bits of rows_q to model cell defects, which
  // lint takes for a second driver
  /* verilator lint_off MULTIDRIVEN */
  always_ff @(posedge clk_i) begin
    if (pend_we_q) begin
      rows_q[pend_sel_q] <= pend_data_q;
    end
  end
  /* verilator lint_on MULTIDRIVEN */

  assign rows_o = rows_q;

endmodule
