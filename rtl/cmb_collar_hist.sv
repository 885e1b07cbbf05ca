module cmb_collar_hist
  import cmb_pkg::*;
#(
    localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT,
    localparam int unsigned HAW = addr_width(CFG.hist_depth),
    localparam int unsigned HW = CFG.hist_width
) (
    input logic clk_i,
    input logic rst_ni,

    // controller
    input  cmb_mode_e                      mode_i,
    input  cmb_remap_t                     remap_i,
    input  cmb_op_t                        op_i,
    input  logic          [MAX_PWIDTH-1:0] cmp_mask_i,
    input  logic                           clr_i,
    input  logic                           cap_load_i,
    output cmb_fail_rec_t                  rec_o,
    output cmb_cap_data_t                  cap_o,
    output logic                           fail_flag_o,
    output logic          [FAIL_CNT_W-1:0] fail_cnt_o,
    output logic                           proto_err_o,

    // transparent tester
    input  logic                    tt_start_i,
    input  logic          [HAW-1:0] tt_addr_i,
    input  logic          [HAW-1:0] tt_last_i,
    input  logic                    tt_stop_i,
    output logic                    tt_idle_o,
    output logic                    tt_in_word_o,
    output logic                    tt_done_o,
    output logic                    tt_skip_o,
    output logic                    tt_fail_o,
    output cmb_fail_rec_t           tt_rec_o,

    // engine side
    input  logic           eng_hist_re_i,
    input  logic [HAW-1:0] eng_hist_raddr_i,
    output logic [ HW-1:0] eng_hist_rdata_o,
    input  logic           eng_hist_we_i,
    input  logic [HAW-1:0] eng_hist_waddr_i,
    input  logic [ HW-1:0] eng_hist_wdata_i,

    // macro side
    output logic           mem_hist_re_o,
    output logic [HAW-1:0] mem_hist_raddr_o,
    input  logic [   HW:0] mem_hist_rdata_i,
    output logic           mem_hist_we_o,
    output logic [HAW-1:0] mem_hist_waddr_o,
    output logic [   HW:0] mem_hist_wdata_o
);

  typedef struct packed {
    logic           re;
    logic [HAW-1:0] addr;
  } hist_rd_req_t;

  typedef struct packed {
    logic           we;
    logic [HAW-1:0] addr;
    logic [HW-1:0]  data;
  } hist_wr_req_t;

  typedef struct packed {
    logic           we;
    logic [HAW-1:0] addr;
    logic [HW:0]    data;
  } hist_mem_wr_req_t;

  hist_rd_req_t     eng_rd;
  hist_wr_req_t     eng_wr;
  hist_rd_req_t     mem_rd;
  hist_mem_wr_req_t mem_wr;

  assign eng_rd.re   = eng_hist_re_i;
  assign eng_rd.addr = eng_hist_raddr_i;
  assign eng_wr.we   = eng_hist_we_i;
  assign eng_wr.addr = eng_hist_waddr_i;
  assign eng_wr.data = eng_hist_wdata_i;

  cmb_collar_2p #(
      .CFG         (CFG),
      .DEPTH       (CFG.hist_depth),
      .WIDTH       (HW),
      .eng_rd_req_t(hist_rd_req_t),
      .eng_wr_req_t(hist_wr_req_t),
      .mem_rd_req_t(hist_rd_req_t),
      .mem_wr_req_t(hist_mem_wr_req_t)
  ) u_collar (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mode_i      (mode_i),
      .remap_i     (remap_i),
      .op_i        (op_i),
      .cmp_mask_i  (cmp_mask_i),
      .clr_i       (clr_i),
      .cap_load_i  (cap_load_i),
      .eng_rd_i    (eng_rd),
      .eng_rdata_o (eng_hist_rdata_o),
      .eng_wr_i    (eng_wr),
      .mem_rd_o    (mem_rd),
      .mem_rdata_i (mem_hist_rdata_i),
      .mem_wr_o    (mem_wr),
      .rec_o       (rec_o),
      .cap_o       (cap_o),
      .fail_flag_o (fail_flag_o),
      .fail_cnt_o  (fail_cnt_o),
      .proto_err_o (proto_err_o),
      .tt_start_i  (tt_start_i),
      .tt_addr_i   (tt_addr_i),
      .tt_last_i   (tt_last_i),
      .tt_stop_i   (tt_stop_i),
      .tt_idle_o   (tt_idle_o),
      .tt_in_word_o(tt_in_word_o),
      .tt_done_o   (tt_done_o),
      .tt_skip_o   (tt_skip_o),
      .tt_fail_o   (tt_fail_o),
      .tt_rec_o    (tt_rec_o)
  );

  assign mem_hist_re_o    = mem_rd.re;
  assign mem_hist_raddr_o = mem_rd.addr;
  assign mem_hist_we_o    = mem_wr.we;
  assign mem_hist_waddr_o = mem_wr.addr;
  assign mem_hist_wdata_o = mem_wr.data;

endmodule
