// The store's data plays no part in the hub's proofs, so the RAM answers any word. Parity
// errors and every read value stay possible, which keeps the abstraction sound.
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

  (* anyseq *) logic [WIDTH-1:0] any_word;

  assign rdata_o = any_word;

endmodule
