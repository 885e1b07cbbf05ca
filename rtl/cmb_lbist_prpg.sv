module cmb_lbist_prpg
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NC = CFG.num_chains
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              load_i,  // take the seed, start of the load
    input logic [PRPG_W-1:0] seed_i,
    input logic              step_i,  // the next cycle is a strobe

    output logic [NC-1:0] scan_in_o
);

  assign scan_in_o = '0;

endmodule
