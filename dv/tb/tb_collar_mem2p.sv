module tb_collar_mem2p #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned AW = cmb_pkg::addr_width(DEPTH)
) (
    input  logic           clk_i,
    input  logic           re_i,
    input  logic [ AW-1:0] raddr_i,
    output logic [WIDTH:0] rdata_o,
    input  logic           we_i,
    input  logic [ AW-1:0] waddr_i,
    input  logic [WIDTH:0] wdata_i
);

  logic [WIDTH:0] rows[DEPTH];

  // random contents stand in for a macro at power-up
  initial begin
    for (int r = 0; r < DEPTH; r++) begin
      for (int b = 0; b <= WIDTH; b++) begin
        rows[r][b] = 1'($urandom);
      end
    end
    for (int b = 0; b <= WIDTH; b++) begin
      rdata_o[b] = 1'($urandom);
    end
  end

  // a read and a write of one row in one cycle return the old data
  always @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= rows[raddr_i];
    end
    if (we_i) begin
      rows[waddr_i] <= wdata_i;
    end
  end

endmodule
