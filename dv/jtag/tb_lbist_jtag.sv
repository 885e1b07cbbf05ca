module tb_lbist_jtag (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o
);

  import cmb_lbist_pkg::*;

  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_SMALL;
  localparam int unsigned NSEG = CFG.num_seg;
  localparam int unsigned NC = CFG.num_chains;
  localparam int unsigned FUNC_W = 4;

  logic tdo_oe;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cmb_lbist_rom_req_t rom_req;
  cmb_lbist_rom_rsp_t rom_rsp;
  logic qsc_req;
  logic qsc_ack;
  logic [NSEG-1:0] seg_test;
  logic [NSEG-1:0] seg_clk_en;
  logic [NSEG-1:0] seg_se;
  logic [NSEG-1:0] seg_xb;
  logic [NSEG-1:0] seg_iso;
  logic [NSEG-1:0] seg_rst_n;
  logic [NC-1:0] scan_in;
  logic [NSEG-1:0][NC-1:0] scan_out;
  logic logic_ready;
  logic lbist_err;
  logic eng_fence;
  logic irq;

  // The strap is low, so no ROM list is needed and the block is ready two
  // cycles after reset. Every run of the test takes its entry from the
  // registers.
  cmb_lbist_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .lbist_post_en_i(1'b0),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .tdo_o          (tdo_o),
      .tdo_oe_o       (tdo_oe),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        ('0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .rom_req_o      (rom_req),
      .rom_rsp_i      (rom_rsp),
      .qsc_req_o      (qsc_req),
      .qsc_ack_i      (qsc_ack),
      .seg_live_i     ('0),
      .seg_test_o     (seg_test),
      .seg_clk_en_o   (seg_clk_en),
      .seg_se_o       (seg_se),
      .seg_xb_o       (seg_xb),
      .seg_iso_o      (seg_iso),
      .seg_rst_no     (seg_rst_n),
      .scan_in_o      (scan_in),
      .scan_out_i     (scan_out),
      .logic_ready_o  (logic_ready),
      .lbist_err_o    (lbist_err),
      .eng_fence_o    (eng_fence),
      .irq_o          (irq)
  );

  // the job scheduler grants every request a cycle later with no segment live
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qsc_ack <= 1'b0;
    end else begin
      qsc_ack <= qsc_req;
    end
  end

  // test-data rom, blank, one cycle per word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rom_rsp <= '0;
    end else begin
      rom_rsp.valid <= rom_req.valid;
      rom_rsp.err   <= 1'b0;
      rom_rsp.data  <= '0;
    end
  end

  // engine segments
  for (genvar s = 0; s < NSEG; s++) begin : g_seg
    logic [FUNC_W-1:0] func_out;

    cmb_lbist_seg_model #(
        .NC    (NC),
        .L     (seg_len(CFG, s)),
        .SEG   (s),
        .XCHAIN(s == 0)
    ) u_seg (
        .clk_i     (clk_i),
        .test_i    (seg_test[s]),
        .clk_en_i  (seg_clk_en[s]),
        .se_i      (seg_se[s]),
        .xb_i      (seg_xb[s]),
        .iso_i     (seg_iso[s]),
        .rst_ni    (seg_rst_n[s]),
        .eng_rst_ni(rst_ni),
        .scan_in_i (scan_in),
        .scan_out_o(scan_out[s]),
        .func_out_o(func_out)
    );
  end

endmodule
