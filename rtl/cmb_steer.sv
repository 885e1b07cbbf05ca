module cmb_steer #(
    parameter int unsigned WIDTH = 72
) (
    input  logic                      col_valid_i,
    input  logic [cmb_pkg::COL_W-1:0] col_i,
    output logic [         WIDTH-1:0] shift_o,
    input  logic [         WIDTH-1:0] wdata_i,
    output logic [           WIDTH:0] wdata_o,
    input  logic [         WIDTH-1:0] rshift_i,
    input  logic [           WIDTH:0] rdata_i,
    output logic [         WIDTH-1:0] rdata_o
);

  // logical bit j moves up one column when a column entry c <= j is valid
  always_comb begin
    for (int unsigned j = 0; j < WIDTH; j++) begin
      shift_o[j] = col_valid_i && (int'(col_i) <= int'(j));
    end
  end

  // write, logical to physical
  // the replaced column keeps its unshifted bit and column WIDTH always takes
  // the top logical bit, so every physical bit is driven
  always_comb begin
    wdata_o[0]     = wdata_i[0];
    wdata_o[WIDTH] = wdata_i[WIDTH-1];
    for (int unsigned p = 1; p < WIDTH; p++) begin
      wdata_o[p] = shift_o[p-1] ? wdata_i[p-1] : wdata_i[p];
    end
  end

  // read, physical to logical
  always_comb begin
    for (int unsigned j = 0; j < WIDTH; j++) begin
      rdata_o[j] = rshift_i[j] ? rdata_i[j+1] : rdata_i[j];
    end
  end

endmodule
