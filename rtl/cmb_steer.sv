module cmb_steer #(
    parameter int unsigned WIDTH = 72
) (
    input  logic                      col_valid_i,
    input  logic [cmb_pkg::COL_W-1:0] col_i,
    output logic [         WIDTH-1:0] shift_o,
    input  logic                      weng_sel_i,
    input  logic [         WIDTH-1:0] weng_i,
    input  logic                      wtest_raw_i,
    input  logic [         WIDTH-1:0] wtest_i,
    input  logic [           WIDTH:0] wtest_raw_data_i,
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
  function automatic logic [WIDTH:0] to_physical(logic [WIDTH-1:0] data, logic [WIDTH-1:0] shift);
    logic [WIDTH:0] phys;
    phys[0]     = data[0];
    phys[WIDTH] = data[WIDTH-1];
    for (int unsigned p = 1; p < WIDTH; p++) begin
      phys[p] = shift[p-1] ? data[p-1] : data[p];
    end
    return phys;
  endfunction

  // Both words are shifted before the engine's write enable picks one, so the
  // enable, which arrives late from the port and fans out to every bit, meets
  // a single mux level on its way to the macro.
  logic [WIDTH:0] wtest_phys;

  assign wtest_phys = wtest_raw_i ? wtest_raw_data_i : to_physical(wtest_i, shift_o);
  assign wdata_o    = weng_sel_i ? to_physical(weng_i, shift_o) : wtest_phys;

  // read, physical to logical
  always_comb begin
    for (int unsigned j = 0; j < WIDTH; j++) begin
      rdata_o[j] = rshift_i[j] ? rdata_i[j+1] : rdata_i[j];
    end
  end

endmodule
