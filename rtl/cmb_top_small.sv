module cmb_top_small
  import cmb_pkg::*;
#(
    localparam cmb_cfg_t CFG = CMB_CFG_SMALL,
    localparam int unsigned NH = CFG.num_hist,
    localparam int unsigned NA = (CFG.num_hash == 0) ? 1 : CFG.num_hash,
    localparam int unsigned NF = (CFG.num_huff == 0) ? 1 : CFG.num_huff,
    localparam int unsigned HAW = addr_width(CFG.hist_depth),
    localparam int unsigned AAW = addr_width(CFG.hash_depth),
    localparam int unsigned FAW = addr_width(CFG.huff_depth),
    localparam int unsigned HW = CFG.hist_width,
    localparam int unsigned AW = CFG.hash_width,
    localparam int unsigned FW = CFG.huff_width,
    localparam int unsigned NS = NUM_STREAMS_MAX,
    localparam int unsigned NMP = num_macros(CFG)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                tck_i,
    input logic                trst_ni,
    input logic                post_en_i,
    input logic [BUDGET_W-1:0] post_budget_i,

    // tap
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // apb
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [REG_ADDR_W-1:0] paddr_i,
    input  logic [          31:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [          31:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // fuse box
    output logic                   fuse_req_o,
    output logic [MACRO_IDX_W-1:0] fuse_addr_o,
    input  logic                   fuse_ack_i,
    input  logic [           31:0] fuse_data_i,
    input  logic                   fuse_err_i,

    // job scheduler
    output logic          qsc_req_o,
    output logic [NS-1:0] qsc_streams_o,
    output logic          qsc_tables_o,
    input  logic          qsc_ack_i,
    input  logic [NS-1:0] stream_live_i,

    // ecc events and errors
    input  logic [NMP-1:0] ecc_ce_i,
    input  logic [NMP-1:0] ecc_ue_i,
    output logic           mem_ready_o,
    output logic           mce_o,
    output logic [ NS-1:0] stream_fence_o,
    output logic [ NS-1:0] job_retry_o,
    output logic           irq_o,

    // history, engine side
    input  logic [NH-1:0]          eng_hist_re_i,
    input  logic [NH-1:0][HAW-1:0] eng_hist_raddr_i,
    output logic [NH-1:0][ HW-1:0] eng_hist_rdata_o,
    input  logic [NH-1:0]          eng_hist_we_i,
    input  logic [NH-1:0][HAW-1:0] eng_hist_waddr_i,
    input  logic [NH-1:0][ HW-1:0] eng_hist_wdata_i,

    // history, macro side
    output logic [NH-1:0]          mem_hist_re_o,
    output logic [NH-1:0][HAW-1:0] mem_hist_raddr_o,
    input  logic [NH-1:0][   HW:0] mem_hist_rdata_i,
    output logic [NH-1:0]          mem_hist_we_o,
    output logic [NH-1:0][HAW-1:0] mem_hist_waddr_o,
    output logic [NH-1:0][   HW:0] mem_hist_wdata_o,

    // hash head, engine side
    input  logic [NA-1:0]          eng_hash_cs_i,
    input  logic [NA-1:0]          eng_hash_we_i,
    input  logic [NA-1:0][AAW-1:0] eng_hash_addr_i,
    input  logic [NA-1:0][ AW-1:0] eng_hash_wdata_i,
    output logic [NA-1:0][ AW-1:0] eng_hash_rdata_o,

    // hash head, macro side
    output logic [NA-1:0]          mem_hash_cs_o,
    output logic [NA-1:0]          mem_hash_we_o,
    output logic [NA-1:0][AAW-1:0] mem_hash_addr_o,
    output logic [NA-1:0][   AW:0] mem_hash_wdata_o,
    input  logic [NA-1:0][   AW:0] mem_hash_rdata_i,

    // huffman, engine side
    input  logic [NF-1:0]          eng_huff_cs_i,
    input  logic [NF-1:0]          eng_huff_we_i,
    input  logic [NF-1:0][FAW-1:0] eng_huff_addr_i,
    input  logic [NF-1:0][ FW-1:0] eng_huff_wdata_i,
    output logic [NF-1:0][ FW-1:0] eng_huff_rdata_o,

    // huffman, macro side
    output logic [NF-1:0]          mem_huff_cs_o,
    output logic [NF-1:0]          mem_huff_we_o,
    output logic [NF-1:0][FAW-1:0] mem_huff_addr_o,
    output logic [NF-1:0][   FW:0] mem_huff_wdata_o,
    input  logic [NF-1:0][   FW:0] mem_huff_rdata_i

);

  cmb_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tck_i           (tck_i),
      .trst_ni         (trst_ni),
      .post_en_i       (post_en_i),
      .post_budget_i   (post_budget_i),
      .tms_i           (tms_i),
      .tdi_i           (tdi_i),
      .tdo_o           (tdo_o),
      .tdo_oe_o        (tdo_oe_o),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .fuse_req_o      (fuse_req_o),
      .fuse_addr_o     (fuse_addr_o),
      .fuse_ack_i      (fuse_ack_i),
      .fuse_data_i     (fuse_data_i),
      .fuse_err_i      (fuse_err_i),
      .qsc_req_o       (qsc_req_o),
      .qsc_streams_o   (qsc_streams_o),
      .qsc_tables_o    (qsc_tables_o),
      .qsc_ack_i       (qsc_ack_i),
      .stream_live_i   (stream_live_i),
      .ecc_ce_i        (ecc_ce_i),
      .ecc_ue_i        (ecc_ue_i),
      .mem_ready_o     (mem_ready_o),
      .mce_o           (mce_o),
      .stream_fence_o  (stream_fence_o),
      .job_retry_o     (job_retry_o),
      .irq_o           (irq_o),
      .eng_hist_re_i   (eng_hist_re_i),
      .eng_hist_raddr_i(eng_hist_raddr_i),
      .eng_hist_rdata_o(eng_hist_rdata_o),
      .eng_hist_we_i   (eng_hist_we_i),
      .eng_hist_waddr_i(eng_hist_waddr_i),
      .eng_hist_wdata_i(eng_hist_wdata_i),
      .mem_hist_re_o   (mem_hist_re_o),
      .mem_hist_raddr_o(mem_hist_raddr_o),
      .mem_hist_rdata_i(mem_hist_rdata_i),
      .mem_hist_we_o   (mem_hist_we_o),
      .mem_hist_waddr_o(mem_hist_waddr_o),
      .mem_hist_wdata_o(mem_hist_wdata_o),
      .eng_hash_cs_i   (eng_hash_cs_i),
      .eng_hash_we_i   (eng_hash_we_i),
      .eng_hash_addr_i (eng_hash_addr_i),
      .eng_hash_wdata_i(eng_hash_wdata_i),
      .eng_hash_rdata_o(eng_hash_rdata_o),
      .mem_hash_cs_o   (mem_hash_cs_o),
      .mem_hash_we_o   (mem_hash_we_o),
      .mem_hash_addr_o (mem_hash_addr_o),
      .mem_hash_wdata_o(mem_hash_wdata_o),
      .mem_hash_rdata_i(mem_hash_rdata_i),
      .eng_huff_cs_i   (eng_huff_cs_i),
      .eng_huff_we_i   (eng_huff_we_i),
      .eng_huff_addr_i (eng_huff_addr_i),
      .eng_huff_wdata_i(eng_huff_wdata_i),
      .eng_huff_rdata_o(eng_huff_rdata_o),
      .mem_huff_cs_o   (mem_huff_cs_o),
      .mem_huff_we_o   (mem_huff_we_o),
      .mem_huff_addr_o (mem_huff_addr_o),
      .mem_huff_wdata_o(mem_huff_wdata_o),
      .mem_huff_rdata_i(mem_huff_rdata_i)
  );

endmodule
