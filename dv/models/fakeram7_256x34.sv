// behaviour of the platform's 256 x 34 macro as the hub uses it: a write stores wd_in
// whole, and rd_out gives the word as it stood before the access and holds between accesses
module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  logic [33:0] mem_q[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem_q[addr_in];
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end
    end
  end

endmodule
