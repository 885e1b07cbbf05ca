module cmb_sram_1p_model #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned PW = 65,
    parameter int unsigned AW = 10
) (
    input  logic          clk_i,
    input  logic          cs_i,
    input  logic          we_i,
    input  logic [AW-1:0] addr_i,
    input  logic [PW-1:0] wdata_i,
    output logic [PW-1:0] rdata_o
);

  `include "cmb_sram_faults.svh"

  initial rdata_o = '0;

  always @(posedge clk_i) begin
    if (x_check && $isunknown(cs_i)) begin
      $error("%m: chip select is unknown");
      rdata_o <= 'x;
    end else if (cs_i) begin
      if (x_check && $isunknown(we_i)) begin
        $error("%m: write enable is unknown");
        rdata_o <= 'x;
      end else if (we_i) begin
        port_write(addr_i, wdata_i);
      end else begin
        rdata_o <= port_read(addr_i);
      end
    end
  end

endmodule
