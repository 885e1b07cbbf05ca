module cmb_lbist_sched
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type run_req_t = cmb_lbist_run_req_t,
    parameter type result_t = cmb_lbist_result_t,
    parameter type regs_out_t = cmb_lbist_regs_out_t,
    localparam int unsigned NSEG = CFG.num_seg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lbist_post_en_i,

    // register file
    input  regs_out_t                                regs_i,
    output result_t                                  result_o,
    output logic                                     post_busy_o,
    output logic                                     post_done_evt_o,
    output logic                                     window_o,
    output logic                                     slice_busy_o,
    output logic                                     defer_inc_o,
    output logic                                     defer_evt_o,
    output logic                                     timeout_evt_o,
    output logic      [MAX_SEG-1:0][ENTRY_IDX_W-1:0] next_entry_o,

    // run control
    output run_req_t run_req_o,
    output logic     hold_release_o,
    input  logic     ctrl_busy_i,
    input  result_t  ctrl_result_i,
    input  logic     ctrl_result_last_i,
    input  logic     ctrl_run_end_i,

    // job scheduler
    output logic            qsc_req_o,
    input  logic            qsc_ack_i,
    input  logic [NSEG-1:0] seg_live_i,

    output logic logic_ready_o
);

endmodule
