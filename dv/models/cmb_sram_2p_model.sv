module cmb_sram_2p_model #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned PW = 73,
    parameter int unsigned AW = 11
) (
    input  logic          clk_i,
    input  logic          re_i,
    input  logic [AW-1:0] raddr_i,
    output logic [PW-1:0] rdata_o,
    input  logic          we_i,
    input  logic [AW-1:0] waddr_i,
    input  logic [PW-1:0] wdata_i
);

  `include "cmb_sram_faults.svh"

  initial rdata_o = '0;

  // the read comes first so that a write to the same row returns old data
  always @(posedge clk_i) begin
    if (x_check && $isunknown(re_i)) begin
      $error("%m: read enable is unknown");
      rdata_o <= 'x;
    end else if (re_i) begin
      rdata_o <= port_read(raddr_i);
    end

    if (x_check && $isunknown(we_i)) $error("%m: write enable is unknown");
    else if (we_i) port_write(waddr_i, wdata_i);
  end

endmodule
