module tb_collar_mem1p #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned AW = cmb_pkg::addr_width(DEPTH)
) (
    input  logic           clk_i,
    input  logic           cs_i,
    input  logic           we_i,
    input  logic [ AW-1:0] addr_i,
    input  logic [WIDTH:0] wdata_i,
    output logic [WIDTH:0] rdata_o
);

  logic [WIDTH:0] rows[DEPTH];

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

  always @(posedge clk_i) begin
    if (cs_i && !we_i) begin
      rdata_o <= rows[addr_i];
    end
    if (cs_i && we_i) begin
      rows[addr_i] <= wdata_i;
    end
  end

endmodule
