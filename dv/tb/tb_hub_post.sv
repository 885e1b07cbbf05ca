module tb_hub_post_engine (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        tck_i,
    input  logic        trst_ni,
    input  logic        tms_i,
    input  logic        tdi_i,
    output logic        tdo_o,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        fuse_req_o,
    output logic [ 4:0] fuse_addr_o,
    input  logic        fuse_ack_i,
    input  logic [31:0] fuse_data_i,
    input  logic        fuse_err_i,
    output logic        mem_ready_o
);

  timeunit 1ps; timeprecision 1ps;

  localparam cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT;
  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NS = CFG.num_hash;
  localparam int unsigned NF = CFG.num_huff;
  localparam int unsigned NM = NH + NS + NF;
  localparam int unsigned HW = CFG.hist_width;
  localparam int unsigned SW = CFG.hash_width;
  localparam int unsigned FW = CFG.huff_width;
  localparam int unsigned HAW = cmb_pkg::addr_width(CFG.hist_depth);
  localparam int unsigned SAW = cmb_pkg::addr_width(CFG.hash_depth);
  localparam int unsigned FAW = cmb_pkg::addr_width(CFG.huff_depth);
  localparam int unsigned NSTREAM = cmb_pkg::NUM_STREAMS_MAX;

  logic [NH-1:0] mem_hist_re;
  logic [NH-1:0][HAW-1:0] mem_hist_raddr;
  logic [NH-1:0][HW:0] mem_hist_rdata;
  logic [NH-1:0] mem_hist_we;
  logic [NH-1:0][HAW-1:0] mem_hist_waddr;
  logic [NH-1:0][HW:0] mem_hist_wdata;
  logic [NS-1:0] mem_hash_cs;
  logic [NS-1:0] mem_hash_we;
  logic [NS-1:0][SAW-1:0] mem_hash_addr;
  logic [NS-1:0][SW:0] mem_hash_wdata;
  logic [NS-1:0][SW:0] mem_hash_rdata;
  logic [NF-1:0] mem_huff_cs;
  logic [NF-1:0] mem_huff_we;
  logic [NF-1:0][FAW-1:0] mem_huff_addr;
  logic [NF-1:0][FW:0] mem_huff_wdata;
  logic [NF-1:0][FW:0] mem_huff_rdata;

  // The hub's penable is shared by every engine, and the memory BIST checks that
  // penable comes only with its own select, so penable is gated with it here.
  logic penable;
  assign penable = penable_i && psel_i;

  cmb_top #(
      .CFG(CFG)
  ) u_mbist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tck_i(tck_i),
      .trst_ni(trst_ni),
      .post_en_i(1'b1),
      .post_budget_i(4'd8),
      .tms_i(tms_i),
      .tdi_i(tdi_i),
      .tdo_o(tdo_o),
      .tdo_oe_o(),
      .psel_i(psel_i),
      .penable_i(penable),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(3'b000),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .fuse_req_o(fuse_req_o),
      .fuse_addr_o(fuse_addr_o),
      .fuse_ack_i(fuse_ack_i),
      .fuse_data_i(fuse_data_i),
      .fuse_err_i(fuse_err_i),
      .qsc_req_o(),
      .qsc_streams_o(),
      .qsc_tables_o(),
      .qsc_ack_i(1'b0),
      .stream_live_i('0),
      .ecc_ce_i('0),
      .ecc_ue_i('0),
      .mem_ready_o(mem_ready_o),
      .mce_o(),
      .stream_fence_o(),
      .job_retry_o(),
      .irq_o(),
      .eng_hist_re_i('0),
      .eng_hist_raddr_i('0),
      .eng_hist_rdata_o(),
      .eng_hist_we_i('0),
      .eng_hist_waddr_i('0),
      .eng_hist_wdata_i('0),
      .eng_hash_cs_i('0),
      .eng_hash_we_i('0),
      .eng_hash_addr_i('0),
      .eng_hash_wdata_i('0),
      .eng_hash_rdata_o(),
      .eng_huff_cs_i('0),
      .eng_huff_we_i('0),
      .eng_huff_addr_i('0),
      .eng_huff_wdata_i('0),
      .eng_huff_rdata_o(),
      .mem_hist_re_o(mem_hist_re),
      .mem_hist_raddr_o(mem_hist_raddr),
      .mem_hist_rdata_i(mem_hist_rdata),
      .mem_hist_we_o(mem_hist_we),
      .mem_hist_waddr_o(mem_hist_waddr),
      .mem_hist_wdata_o(mem_hist_wdata),
      .mem_hash_cs_o(mem_hash_cs),
      .mem_hash_we_o(mem_hash_we),
      .mem_hash_addr_o(mem_hash_addr),
      .mem_hash_wdata_o(mem_hash_wdata),
      .mem_hash_rdata_i(mem_hash_rdata),
      .mem_huff_cs_o(mem_huff_cs),
      .mem_huff_we_o(mem_huff_we),
      .mem_huff_addr_o(mem_huff_addr),
      .mem_huff_wdata_o(mem_huff_wdata),
      .mem_huff_rdata_i(mem_huff_rdata)
  );

  for (genvar i = 0; i < NH; i++) begin : g_hist
    cmb_sram_2p_model #(
        .DEPTH(CFG.hist_depth),
        .PW(HW + 1),
        .AW(HAW)
    ) u_mem (
        .clk_i(clk_i),
        .re_i(mem_hist_re[i]),
        .raddr_i(mem_hist_raddr[i]),
        .rdata_o(mem_hist_rdata[i]),
        .we_i(mem_hist_we[i]),
        .waddr_i(mem_hist_waddr[i]),
        .wdata_i(mem_hist_wdata[i])
    );
  end

  for (genvar i = 0; i < NS; i++) begin : g_hash
    cmb_sram_1p_model #(
        .DEPTH(CFG.hash_depth),
        .PW(SW + 1),
        .AW(SAW)
    ) u_mem (
        .clk_i(clk_i),
        .cs_i(mem_hash_cs[i]),
        .we_i(mem_hash_we[i]),
        .addr_i(mem_hash_addr[i]),
        .wdata_i(mem_hash_wdata[i]),
        .rdata_o(mem_hash_rdata[i])
    );
  end

  for (genvar i = 0; i < NF; i++) begin : g_huff
    cmb_sram_1p_model #(
        .DEPTH(CFG.huff_depth),
        .PW(FW + 1),
        .AW(FAW)
    ) u_mem (
        .clk_i(clk_i),
        .cs_i(mem_huff_cs[i]),
        .we_i(mem_huff_we[i]),
        .addr_i(mem_huff_addr[i]),
        .wdata_i(mem_huff_wdata[i]),
        .rdata_o(mem_huff_rdata[i])
    );
  end

endmodule
