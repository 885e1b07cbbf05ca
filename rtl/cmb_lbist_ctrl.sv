module cmb_lbist_ctrl
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type run_req_t = cmb_lbist_run_req_t,
    parameter type result_t = cmb_lbist_result_t,
    parameter type entry_t = cmb_lbist_entry_t,
    parameter type seq_cmd_t = cmb_lbist_seq_cmd_t,
    parameter type rom_req_t = cmb_lbist_rom_req_t,
    parameter type rom_rsp_t = cmb_lbist_rom_rsp_t,
    localparam int unsigned NSEG = CFG.num_seg
) (
    input logic clk_i,
    input logic rst_ni,

    // scheduler
    input  run_req_t                 run_req_i,
    input  logic                     abort_i,
    input  logic                     hold_release_i,
    output logic                     busy_o,
    output result_t                  result_o,
    output logic                     result_last_o,
    output logic                     run_end_o,
    output logic                     test_busy_o,
    output logic     [SEG_IDX_W-1:0] test_seg_o,
    output logic                     dump_busy_o,

    // entry registers
    input entry_t entry_regs_i,

    // test-data rom
    output rom_req_t rom_req_o,
    input  rom_rsp_t rom_rsp_i,

    // pattern sequencer
    output seq_cmd_t seq_cmd_o,
    output logic     seq_abort_o,
    input  logic     seq_end_i,
    input  logic     seq_aborted_i,

    // misr
    input logic                 sig_valid_i,
    input logic [MAX_SIG_W-1:0] signature_i,
    input logic                 sig_match_i,

    // dump fifo
    input  logic dump_empty_i,
    output logic dump_flush_o,

    // segments
    output logic [NSEG-1:0] seg_test_o,
    output logic [NSEG-1:0] seg_xb_o,
    output logic [NSEG-1:0] seg_iso_o,
    output logic [NSEG-1:0] seg_rst_no
);

endmodule
