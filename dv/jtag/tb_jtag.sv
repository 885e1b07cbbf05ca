module tb_jtag (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o
);

  localparam cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_SMALL;
  localparam int unsigned NUM_CTRL = 2;
  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NS = CFG.num_hash;
  localparam int unsigned NF = CFG.num_huff;
  localparam int unsigned NM = NH + NS + NF;
  localparam int unsigned HD = CFG.hist_depth;
  localparam int unsigned SD = CFG.hash_depth;
  localparam int unsigned FD = CFG.huff_depth;
  localparam int unsigned HW = CFG.hist_width;
  localparam int unsigned SW = CFG.hash_width;
  localparam int unsigned FW = CFG.huff_width;
  localparam int unsigned HAW = cmb_pkg::addr_width(HD);
  localparam int unsigned SAW = cmb_pkg::addr_width(SD);
  localparam int unsigned FAW = cmb_pkg::addr_width(FD);
  localparam int unsigned NSTREAM = cmb_pkg::NUM_STREAMS_MAX;

  // The stuck-at cell is given by plusargs so that the runner and the reference
  // model share one definition.
  function automatic bit stuck_cell(input int ctrl, input int macro, output int row,
                                    output int bit_idx, output bit value);
    int plus_ctrl;
    int plus_macro;
    int plus_value;
    bit complete;
    if (!$value$plusargs("stuck_ctrl=%d", plus_ctrl)) return 1'b0;
    complete = $value$plusargs("stuck_macro=%d", plus_macro) != 0;
    complete &= $value$plusargs("stuck_row=%d", row) != 0;
    complete &= $value$plusargs("stuck_bit=%d", bit_idx) != 0;
    complete &= $value$plusargs("stuck_value=%d", plus_value) != 0;
    if (!complete) begin
      $error("stuck_ctrl given without stuck_macro, stuck_row, stuck_bit and stuck_value");
      return 1'b0;
    end
    value = plus_value[0];
    return plus_ctrl == ctrl && plus_macro == macro;
  endfunction

  // scan chain, controller 0 next to the adapter's TDI
  logic [NUM_CTRL:0] chain;

  assign chain[0] = tdi_i;
  assign tdo_o = chain[NUM_CTRL];

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_ctrl
    logic tdo_oe;
    logic fuse_req;
    logic [4:0] fuse_addr;
    logic fuse_ack;
    logic [31:0] fuse_data;
    logic fuse_err;

    logic [31:0] prdata;
    logic pready;
    logic pslverr;
    logic qsc_req;
    logic [NSTREAM-1:0] qsc_streams;
    logic qsc_tables;
    logic qsc_ack;
    logic mem_ready;
    logic mce;
    logic [NSTREAM-1:0] stream_fence;
    logic [NSTREAM-1:0] job_retry;
    logic irq;

    // the job scheduler grants every quiesce request a cycle later, with no
    // stream live, and drops the grant with the request
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        qsc_ack <= 1'b0;
      end else begin
        qsc_ack <= qsc_req;
      end
    end

    logic [NH-1:0][HW-1:0] eng_hist_rdata;
    logic [NS-1:0][SW-1:0] eng_hash_rdata;
    logic [NF-1:0][FW-1:0] eng_huff_rdata;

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

    // Controller 0 runs POST on its own. Controller 1 waits for RELEASE.
    cmb_top_small u_top (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .tck_i           (tck_i),
        .trst_ni         (trst_ni),
        .post_en_i       (c == 0),
        .post_budget_i   ('0),
        .tms_i           (tms_i),
        .tdi_i           (chain[c]),
        .tdo_o           (chain[c+1]),
        .tdo_oe_o        (tdo_oe),
        .psel_i          (1'b0),
        .penable_i       (1'b0),
        .pwrite_i        (1'b0),
        .paddr_i         ('0),
        .pwdata_i        ('0),
        .pstrb_i         ('0),
        .pprot_i         ('0),
        .prdata_o        (prdata),
        .pready_o        (pready),
        .pslverr_o       (pslverr),
        .fuse_req_o      (fuse_req),
        .fuse_addr_o     (fuse_addr),
        .fuse_ack_i      (fuse_ack),
        .fuse_data_i     (fuse_data),
        .fuse_err_i      (fuse_err),
        .qsc_req_o       (qsc_req),
        .qsc_streams_o   (qsc_streams),
        .qsc_tables_o    (qsc_tables),
        .qsc_ack_i       (qsc_ack),
        .stream_live_i   ('0),
        .ecc_ce_i        ('0),
        .ecc_ue_i        ('0),
        .mem_ready_o     (mem_ready),
        .mce_o           (mce),
        .stream_fence_o  (stream_fence),
        .job_retry_o     (job_retry),
        .irq_o           (irq),
        .eng_hist_re_i   ('0),
        .eng_hist_raddr_i('0),
        .eng_hist_rdata_o(eng_hist_rdata),
        .eng_hist_we_i   ('0),
        .eng_hist_waddr_i('0),
        .eng_hist_wdata_i('0),
        .mem_hist_re_o   (mem_hist_re),
        .mem_hist_raddr_o(mem_hist_raddr),
        .mem_hist_rdata_i(mem_hist_rdata),
        .mem_hist_we_o   (mem_hist_we),
        .mem_hist_waddr_o(mem_hist_waddr),
        .mem_hist_wdata_o(mem_hist_wdata),
        .eng_hash_cs_i   ('0),
        .eng_hash_we_i   ('0),
        .eng_hash_addr_i ('0),
        .eng_hash_wdata_i('0),
        .eng_hash_rdata_o(eng_hash_rdata),
        .mem_hash_cs_o   (mem_hash_cs),
        .mem_hash_we_o   (mem_hash_we),
        .mem_hash_addr_o (mem_hash_addr),
        .mem_hash_wdata_o(mem_hash_wdata),
        .mem_hash_rdata_i(mem_hash_rdata),
        .eng_huff_cs_i   ('0),
        .eng_huff_we_i   ('0),
        .eng_huff_addr_i ('0),
        .eng_huff_wdata_i('0),
        .eng_huff_rdata_o(eng_huff_rdata),
        .mem_huff_cs_o   (mem_huff_cs),
        .mem_huff_we_o   (mem_huff_we),
        .mem_huff_addr_o (mem_huff_addr),
        .mem_huff_wdata_o(mem_huff_wdata),
        .mem_huff_rdata_i(mem_huff_rdata)
    );

    cmb_fuse_model #(
        .NM(NM)
    ) u_fuse (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (fuse_req),
        .addr_i(fuse_addr),
        .ack_o (fuse_ack),
        .data_o(fuse_data),
        .err_o (fuse_err)
    );

    // macros
    for (genvar i = 0; i < NH; i++) begin : g_hist
      cmb_sram_2p_model #(
          .DEPTH(HD),
          .PW(HW + 1),
          .AW(HAW)
      ) u_mem (
          .clk_i  (clk_i),
          .re_i   (mem_hist_re[i]),
          .raddr_i(mem_hist_raddr[i]),
          .rdata_o(mem_hist_rdata[i]),
          .we_i   (mem_hist_we[i]),
          .waddr_i(mem_hist_waddr[i]),
          .wdata_i(mem_hist_wdata[i])
      );

      initial begin : inject
        int row;
        int bit_idx;
        bit value;
        if (stuck_cell(c, i, row, bit_idx, value)) u_mem.add_stuck(row, bit_idx, value);
      end
    end

    for (genvar i = 0; i < NS; i++) begin : g_hash
      cmb_sram_1p_model #(
          .DEPTH(SD),
          .PW(SW + 1),
          .AW(SAW)
      ) u_mem (
          .clk_i  (clk_i),
          .cs_i   (mem_hash_cs[i]),
          .we_i   (mem_hash_we[i]),
          .addr_i (mem_hash_addr[i]),
          .wdata_i(mem_hash_wdata[i]),
          .rdata_o(mem_hash_rdata[i])
      );

      initial begin : inject
        int row;
        int bit_idx;
        bit value;
        if (stuck_cell(c, NH + i, row, bit_idx, value)) u_mem.add_stuck(row, bit_idx, value);
      end
    end

    for (genvar i = 0; i < NF; i++) begin : g_huff
      cmb_sram_1p_model #(
          .DEPTH(FD),
          .PW(FW + 1),
          .AW(FAW)
      ) u_mem (
          .clk_i  (clk_i),
          .cs_i   (mem_huff_cs[i]),
          .we_i   (mem_huff_we[i]),
          .addr_i (mem_huff_addr[i]),
          .wdata_i(mem_huff_wdata[i]),
          .rdata_o(mem_huff_rdata[i])
      );

      initial begin : inject
        int row;
        int bit_idx;
        bit value;
        if (stuck_cell(c, NH + NS + i, row, bit_idx, value)) u_mem.add_stuck(row, bit_idx, value);
      end
    end
  end

endmodule
