module cmb_lbist_top
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type rom_req_t = cmb_lbist_rom_req_t,
    parameter type rom_rsp_t = cmb_lbist_rom_rsp_t,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned NC = CFG.num_chains
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,
    input logic lbist_post_en_i,

    // tap
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // apb
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // test-data rom
    output rom_req_t rom_req_o,
    input  rom_rsp_t rom_rsp_i,

    // job scheduler
    output logic            qsc_req_o,
    input  logic            qsc_ack_i,
    input  logic [NSEG-1:0] seg_live_i,

    // engine segments
    output logic [NSEG-1:0]         seg_test_o,
    output logic [NSEG-1:0]         seg_clk_en_o,
    output logic [NSEG-1:0]         seg_se_o,
    output logic [NSEG-1:0]         seg_xb_o,
    output logic [NSEG-1:0]         seg_iso_o,
    output logic [NSEG-1:0]         seg_rst_no,
    output logic [  NC-1:0]         scan_in_o,
    input  logic [NSEG-1:0][NC-1:0] scan_out_i,

    // results
    output logic logic_ready_o,
    output logic lbist_err_o,
    output logic eng_fence_o,
    output logic irq_o
);

endmodule
