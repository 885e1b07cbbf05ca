module cmb_lbist_seq
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned FREE_W = $clog2(CFG.fifo_depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // run control
    input  cmb_lbist_seq_cmd_t cmd_i,
    input  logic               abort_i,
    output logic               end_o,
    output logic               aborted_o,

    // segment under test
    output logic [NSEG-1:0] seg_se_o,
    output logic [NSEG-1:0] seg_clk_en_o,

    // pattern source
    output logic prpg_step_o,  // the next cycle is a strobe

    // response side, strobe of this cycle
    output logic             strobe_unload_o,
    output logic             strobe_dump_o,
    output logic             strobe_last_o,
    output logic [LEN_W-1:0] strobe_index_o,

    // free dump fifo entries
    input logic [FREE_W-1:0] dump_free_i
);

  assign end_o = 1'b0;
  assign aborted_o = 1'b0;
  assign seg_se_o = '0;
  assign seg_clk_en_o = '0;
  assign prpg_step_o = 1'b0;
  assign strobe_unload_o = 1'b0;
  assign strobe_dump_o = 1'b0;
  assign strobe_last_o = 1'b0;
  assign strobe_index_o = '0;

endmodule
