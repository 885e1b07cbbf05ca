module cmb_lbist_misr
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned NC = CFG.num_chains
) (
    input logic clk_i,
    input logic rst_ni,

    // test command, taken while valid
    input cmb_lbist_seq_cmd_t cmd_i,

    // segment scan outputs
    input logic [NSEG-1:0][NC-1:0] scan_out_i,

    // strobe of this cycle, from the sequencer
    input logic             strobe_unload_i,  // compacted
    input logic             strobe_dump_i,    // also written to the dump fifo
    input logic             strobe_last_i,    // last strobe of the test
    input logic [LEN_W-1:0] strobe_index_i,

    // masked slice to the dump fifo
    output logic             dump_push_o,
    output logic [LEN_W-1:0] dump_index_o,
    output logic [   NC-1:0] dump_slice_o,

    // final signature
    output logic                 sig_valid_o,
    output logic [MAX_SIG_W-1:0] signature_o,
    output logic                 sig_match_o
);

  assign dump_push_o  = 1'b0;
  assign dump_index_o = '0;
  assign dump_slice_o = '0;
  assign sig_valid_o  = 1'b0;
  assign signature_o  = '0;
  assign sig_match_o  = 1'b0;

endmodule
