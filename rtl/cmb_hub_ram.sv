module cmb_hub_ram #(
    parameter  int unsigned DEPTH  = 192,
    parameter  int unsigned WIDTH  = 34,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef CMB_HUB_FAKERAM
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 34;
  localparam int unsigned MACRO_ADDR_W = 8;

  logic [MACRO_ADDR_W-1:0] macro_addr;

  if (DEPTH > MACRO_DEPTH || WIDTH != MACRO_WIDTH) begin : g_macro_fit
    $error("cmb_hub_ram: %0d x %0d does not fit fakeram7_256x34", DEPTH, WIDTH);
  end

  assign macro_addr = MACRO_ADDR_W'(addr_i);

  fakeram7_256x34 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(macro_addr),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
  );
`else
  // read before write, as the macro does
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      rdata_q <= mem_q[addr_i];
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

endmodule
