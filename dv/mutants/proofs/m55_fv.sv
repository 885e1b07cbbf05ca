// Row m55 sets the reset value of the register file's response error (rsp_err_q) to 1. The
// register drives only tap_rsp_o.err, which the block connects only to the bridge's bus_rsp_i,
// and the bridge reads that only to load eng_rsp_q in ENG_ACCESS with bus_ack_i high. bus_ack_i
// is tap_ack_q of the register file, set only by an edge with tap_access high, which also loads
// rsp_err_q from refuse. So the shadow below, with the row's reset value and the design's own
// load, equals rsp_err_q at every sample.
//
// No assumption is taken from the block's harnesses, because that of the logic BIST keeps the TAP
// in reset and so never reaches the reader. Every input of the block is free, the two clocks and
// both resets included. The only assumption is that rst_ni is low until the first clk_i edge,
// which is the power-on reset.
module m55_fv
  import cmb_lbist_pkg::*;
#(
    localparam cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned NC = CFG.num_chains
) (
    input logic clk_i,
    input logic rst_free,
    input logic tck_i,
    input logic trst_ni,
    input logic lbist_post_en_i,
    input logic tms_i,
    input logic tdi_i,

    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic [ 2:0] pprot_i,

    input cmb_lbist_rom_rsp_t rom_rsp_i,
    input logic               qsc_ack_i,
    input logic [NSEG-1:0]    seg_live_i,

    input logic [NSEG-1:0][NC-1:0] scan_out_i
);

  // power-on reset
  logic started = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;

  assign rst_ni = rst_free & started;

  cmb_lbist_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .lbist_post_en_i(lbist_post_en_i),
      .tms_i          (tms_i),
      .tdi_i          (tdi_i),
      .tdo_o          (),
      .tdo_oe_o       (),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (),
      .pready_o       (),
      .pslverr_o      (),
      .rom_req_o      (),
      .rom_rsp_i      (rom_rsp_i),
      .qsc_req_o      (),
      .qsc_ack_i      (qsc_ack_i),
      .seg_live_i     (seg_live_i),
      .seg_test_o     (),
      .seg_clk_en_o   (),
      .seg_se_o       (),
      .seg_xb_o       (),
      .seg_iso_o      (),
      .seg_rst_no     (),
      .scan_in_o      (),
      .scan_out_i     (scan_out_i),
      .logic_ready_o  (),
      .lbist_err_o    (),
      .eng_fence_o    (),
      .irq_o          ()
  );

  // mutated register
  logic rsp_err_shadow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsp_err_shadow <= 1'b1;
    else if (u_top.u_regs.acc_valid) rsp_err_shadow <= u_top.u_regs.refuse;
  end

  // bridge sample, 2'd1 being ENG_ACCESS
  logic sampled;

  assign sampled = u_top.u_access.u_bridge.eng_state_q == 2'd1 && u_top.u_access.u_bridge.bus_ack_i;

  // every sample needs tap_ack_q, so the first check is the lemma of the second
  always_comb begin
    if (u_top.u_regs.tap_ack_q) assert (rsp_err_shadow == u_top.u_regs.rsp_err_q);
    if (sampled) assert (u_top.u_access.u_bridge.bus_rsp_i.err == rsp_err_shadow);
  end

endmodule
