// assertions of the task, one bit each as numbered in the checker
`ifndef LBIST_CHECK
`define LBIST_CHECK 21'h1FFFFF
`endif

module lbist_fv
  import cmb_lbist_pkg::*;
#(
    // patterns, gap and divider limits of the entries, ROM and entry registers alike
    parameter int unsigned MAX_P = 2,
    parameter int unsigned MAX_G = 2,
    parameter int unsigned MAX_D = 2,
    // 1: only dump entries are run by software, 0: DUMP is free
    parameter bit DUMP_ONLY = 0,
    // 1: the strap is low, 0: it is free
    parameter bit NO_POST = 0,
    // 1: software stays silent, so only POST runs
    parameter bit NO_SW = 0,
    localparam cmb_lbist_cfg_t CFG = LBIST_CFG_SMALL,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned NC = CFG.num_chains,
    localparam int unsigned ROM_LATENCY = 4
) (
    input logic clk_i,
    input logic post_en_free,

    input logic        psel_free,
    input logic        penable_free,
    input logic        pwrite_free,
    input logic [11:0] paddr_free,
    input logic [31:0] pwdata_free,

    input logic        rsp_free,
    input logic        err_free,
    input logic [31:0] data_free,

    input logic            ack_free,
    input logic [NSEG-1:0] live_free,

    input logic [NSEG-1:0][NC-1:0] scan_out_free
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  logic            post_en;
  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    11:0] paddr;
  logic [    31:0] pwdata;
  logic [    31:0] prdata;
  logic            pready;
  logic            pslverr;
  cmb_lbist_rom_req_t rom_req;
  cmb_lbist_rom_rsp_t rom_rsp;
  logic            qsc_req;
  logic            qsc_ack;
  logic [NSEG-1:0] seg_test;
  logic [NSEG-1:0] seg_clk_en;
  logic [NSEG-1:0] seg_se;
  logic [NSEG-1:0] seg_xb;
  logic [NSEG-1:0] seg_iso;
  logic [NSEG-1:0] seg_rst_n;
  logic [  NC-1:0] scan_in;
  logic            logic_ready;
  logic            lbist_err;
  logic            eng_fence;
  logic            irq;
  logic            tdo;
  logic            tdo_oe;

  assign post_en = NO_POST ? 1'b0 : post_en_free;
  assign psel = NO_SW ? 1'b0 : psel_free;
  assign penable = penable_free;
  assign pwrite = pwrite_free;
  assign paddr = paddr_free;
  assign pwdata = pwdata_free;

  // the tap stays in reset
  cmb_lbist_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tck_i          (1'b0),
      .trst_ni        (1'b0),
      .lbist_post_en_i(post_en),
      .tms_i          (1'b0),
      .tdi_i          (1'b0),
      .tdo_o          (tdo),
      .tdo_oe_o       (tdo_oe),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .rom_req_o      (rom_req),
      .rom_rsp_i      (rom_rsp),
      .qsc_req_o      (qsc_req),
      .qsc_ack_i      (qsc_ack),
      .seg_live_i     (live_free),
      .seg_test_o     (seg_test),
      .seg_clk_en_o   (seg_clk_en),
      .seg_se_o       (seg_se),
      .seg_xb_o       (seg_xb),
      .seg_iso_o      (seg_iso),
      .seg_rst_no     (seg_rst_n),
      .scan_in_o      (scan_in),
      .scan_out_i     (scan_out_free),
      .logic_ready_o  (logic_ready),
      .lbist_err_o    (lbist_err),
      .eng_fence_o    (eng_fence),
      .irq_o          (irq)
  );

  bind cmb_lbist_top cmb_lbist_props #(
      .CFG(CFG),
      .CNT_W(10),
      .CHECK(`LBIST_CHECK)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rom_req_o    (rom_req_o),
      .rom_rsp_i    (rom_rsp_i),
      .qsc_req_o    (qsc_req_o),
      .qsc_ack_i    (qsc_ack_i),
      .seg_test_o   (seg_test_o),
      .seg_clk_en_o (seg_clk_en_o),
      .seg_se_o     (seg_se_o),
      .seg_xb_o     (seg_xb_o),
      .seg_iso_o    (seg_iso_o),
      .seg_rst_no   (seg_rst_no),
      .scan_out_i   (scan_out_i),
      .logic_ready_o(logic_ready_o),
      .regs_out     (regs_out),
      .dump_head    (dump_head),
      .slice_busy   (slice_busy),
      .run_busy     (u_regs.run_status_q.busy),
      .signature    (signature)
  );

  // entry control word within the harness limits
  function automatic logic ctl_ok(logic [31:0] word);
    cmb_lbist_ctl_word_t ctl;
    ctl = word;
    return 32'(ctl.patterns) <= MAX_P && 32'(ctl.gap) <= MAX_G && 32'(ctl.div) <= MAX_D &&
        ctl.reserved == '0 && (!DUMP_ONLY || ctl.dump);
  endfunction

  // rom answers in order, one to ROM_LATENCY cycles after the request
  logic [7:0][2:0] rom_word_q;
  logic [7:0][1:0] rom_age_q;
  logic [3:0] rom_count_q;

  logic [3:0] rom_slot;

  assign rom_slot = rom_rsp.valid ? rom_count_q - 4'd1 : rom_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rom_word_q  <= '0;
      rom_age_q   <= '0;
      rom_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < 8; i++) begin
        if (rom_rsp.valid && i < 7) begin
          rom_word_q[i] <= rom_word_q[i+1];
          rom_age_q[i]  <= rom_age_q[i+1] == 2'd3 ? 2'd3 : rom_age_q[i+1] + 2'd1;
        end else if (rom_age_q[i] != 2'd3) begin
          rom_age_q[i] <= rom_age_q[i] + 2'd1;
        end
      end
      if (rom_req.valid) begin
        rom_word_q[rom_slot] <= rom_req.addr[2:0];
        rom_age_q[rom_slot]  <= 2'd0;
      end
      rom_count_q <= rom_slot + (rom_req.valid ? 4'd1 : 4'd0);
    end
  end

  assign rom_rsp.valid = rsp_free && rom_count_q != '0;
  assign rom_rsp.err   = err_free;
  assign rom_rsp.data  = data_free;

  // apb requester
  logic psel_q;
  logic penable_q;
  logic pready_q;
  logic pwrite_q;
  logic [11:0] paddr_q;
  logic [31:0] pwdata_q;

  always_ff @(posedge clk_i) begin
    psel_q    <= psel;
    penable_q <= penable;
    pready_q  <= pready;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pwdata_q  <= pwdata;
  end

  // job scheduler, four-phase
  logic ack_q = 1'b0;
  logic req_q = 1'b0;
  logic post_en_q;

  always_ff @(posedge clk_i) begin
    ack_q <= qsc_ack;
    req_q <= qsc_req;
    post_en_q <= post_en_free;
  end

  assign qsc_ack = ack_free;

  always_comb begin
    if (rst_ni) assume (post_en_free == post_en_q);

    if (rom_count_q != '0 && rom_age_q[0] == 2'(ROM_LATENCY - 1)) assume (rsp_free);
    if (rom_rsp.valid && rom_word_q[0] == 3'd0) assume (ctl_ok(data_free));
    if (rom_rsp.valid && rom_word_q[0] == 3'd1) assume (data_free != '0);

    if (!rst_ni) assume (!psel && !ack_free);
    assume (!penable || psel);
    if (!psel_q || (penable_q && pready_q)) assume (!penable);
    if (psel_q && !penable_q) begin
      assume (psel && penable && pwrite == pwrite_q && paddr == paddr_q && pwdata == pwdata_q);
    end
    if (psel_q && penable_q && !pready_q) begin
      assume (psel && penable && pwrite == pwrite_q && paddr == paddr_q && pwdata == pwdata_q);
    end
    if (psel && pwrite) begin
      assume (paddr inside {12'h004, 12'h008, 12'h010, 12'h028, 12'h02C, 12'h030,
                            12'h040, 12'h044, 12'h048, 12'h06C});
      if (paddr == 12'h004) assume (pwdata[31:2] == '0);
      if (paddr == 12'h008) assume (pwdata[31:9] == '0 && pwdata[3] == 1'b0);
      if (paddr == 12'h028) assume (pwdata[31:4] == '0);
      if (paddr == 12'h02C) assume (pwdata[31:3] == '0);
      if (paddr == 12'h040) assume (ctl_ok(pwdata));
      if (paddr == 12'h044) assume (pwdata != '0);
    end

    if (!req_q) assume (!ack_free || ack_q);
    if (req_q) assume (ack_free || !ack_q);
  end

`ifdef LBIST_COVER
  // reachability of the proofs' interesting states
  logic test_q = 1'b0;
  logic capture_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    test_q <= seg_test != '0;
    if ((seg_clk_en & ~seg_se) != '0) capture_seen_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_capture : cover ((seg_clk_en & ~seg_se) != '0);
      c_test_end : cover (test_q && seg_test == '0 && capture_seen_q);
      c_release : cover (seg_iso == '0 && capture_seen_q);
      c_ready : cover (logic_ready && capture_seen_q);
      c_window : cover (logic_ready && qsc_req && qsc_ack && seg_iso != '0);
      c_abort : cover (u_top.regs_out.abort && seg_iso != '0);
      c_dump_full : cover (u_top.dump_head.count == 3'd4);
      c_dump_pop : cover (u_top.regs_out.dump_pop && u_top.dump_head.index == 11'd3);
    end
  end
`endif

endmodule
