module cmb_lbist_dump
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NC = CFG.num_chains,
    localparam int unsigned FREE_W = $clog2(CFG.fifo_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // masked slices of the dump unload
    input logic             push_i,
    input logic [LEN_W-1:0] push_index_i,
    input logic [   NC-1:0] push_slice_i,

    // register file
    input  logic                 pop_i,
    output cmb_lbist_dump_head_t head_o,

    // run control and sequencer
    input  logic              flush_i,
    output logic              empty_o,
    output logic [FREE_W-1:0] free_o
);

  assign head_o  = '0;
  assign empty_o = 1'b1;
  assign free_o  = FREE_W'(CFG.fifo_depth);

endmodule
