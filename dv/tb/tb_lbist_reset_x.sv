module tb_lbist_reset_x;

  timeunit 1ps; timeprecision 1ps;

  import cmb_lbist_pkg::*;

  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT;
  localparam int unsigned NSEG = CFG.num_seg;
  localparam int unsigned NC = CFG.num_chains;
  localparam int unsigned CLK_HALF_PS = 1042;
  localparam int unsigned TCK_HALF_PS = 10000;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 10000;

  // one legal entry a segment: P=1, D=1, G=1, LAST, seed 1, no mask, signature 0
  localparam logic [31:0] ENTRY_CTL = 32'hC011_0001;

  logic clk;
  logic tck;
  logic rst_n;
  logic trst_n;
  bit post_en;
  bit rom_answer;
  bit in_reset;
  bit released;
  int unsigned errors;
  int unsigned checked;
  int unsigned tested;
  int unsigned requests;

  logic tdo;
  logic tdo_oe;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  cmb_lbist_rom_req_t rom_req;
  cmb_lbist_rom_rsp_t rom_rsp;
  logic qsc_req;
  logic [NSEG-1:0] seg_test;
  logic [NSEG-1:0] seg_clk_en;
  logic [NSEG-1:0] seg_se;
  logic [NSEG-1:0] seg_xb;
  logic [NSEG-1:0] seg_iso;
  logic [NSEG-1:0] seg_rst_n;
  logic [NC-1:0] scan_in;
  logic logic_ready;
  logic lbist_err;
  logic eng_fence;
  logic irq;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = !clk;
  end

  initial begin
    tck = 1'b0;
    #(TCK_HALF_PS / 3);
    forever #(TCK_HALF_PS) tck = !tck;
  end

  // Every input but the resets is held. With +post the strap asks for POST, and with
  // +rom_answer the ROM gives every segment one passing entry, so that POST tests
  // each segment and the segment ports move.
  always @(posedge clk) begin
    rom_rsp.valid <= rom_answer && rom_req.valid === 1'b1;
    rom_rsp.err <= 1'b0;
    case (rom_req.addr[2:0])
      3'd0: rom_rsp.data <= ENTRY_CTL;
      3'd1: rom_rsp.data <= 32'h1;
      default: rom_rsp.data <= '0;
    endcase
  end

  cmb_lbist_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tck_i          (tck),
      .trst_ni        (trst_n),
      .lbist_post_en_i(post_en),
      .tms_i          (1'b0),
      .tdi_i          (1'b0),
      .tdo_o          (tdo),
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
      .qsc_ack_i      (1'b0),
      .seg_live_i     ('0),
      .seg_test_o     (seg_test),
      .seg_clk_en_o   (seg_clk_en),
      .seg_se_o       (seg_se),
      .seg_xb_o       (seg_xb),
      .seg_iso_o      (seg_iso),
      .seg_rst_no     (seg_rst_n),
      .scan_in_o      (scan_in),
      .scan_out_i     ('0),
      .logic_ready_o  (logic_ready),
      .lbist_err_o    (lbist_err),
      .eng_fence_o    (eng_fence),
      .irq_o          (irq)
  );

  // control outputs by name
  function automatic void report(string phase, string name, string value);
    errors++;
    if (errors <= 20) $display("ERROR %0t ps, %s: %s is %s", $time, phase, name, value);
  endfunction

  `define LBIST_KNOWN(SIGNAL, NAME) \
    if ($isunknown(SIGNAL)) report(phase, NAME, $sformatf("%b", SIGNAL));

  function automatic void check_known(string phase);
    checked++;
    `LBIST_KNOWN(seg_test, "seg_test_o")
    `LBIST_KNOWN(seg_clk_en, "seg_clk_en_o")
    `LBIST_KNOWN(seg_se, "seg_se_o")
    `LBIST_KNOWN(seg_xb, "seg_xb_o")
    `LBIST_KNOWN(seg_iso, "seg_iso_o")
    `LBIST_KNOWN(seg_rst_n, "seg_rst_no")
    `LBIST_KNOWN(scan_in, "scan_in_o")
    `LBIST_KNOWN(logic_ready, "logic_ready_o")
    `LBIST_KNOWN(lbist_err, "lbist_err_o")
    `LBIST_KNOWN(eng_fence, "eng_fence_o")
    `LBIST_KNOWN(irq, "irq_o")
    `LBIST_KNOWN(qsc_req, "qsc_req_o")
    `LBIST_KNOWN(rom_req.valid, "rom_req_o.valid")
    if (rom_req.valid === 1'b1) `LBIST_KNOWN(rom_req.addr, "rom_req_o.addr")
    `LBIST_KNOWN(pready, "pready_o")
    `LBIST_KNOWN(pslverr, "pslverr_o")
    `LBIST_KNOWN(prdata, "prdata_o")
    `LBIST_KNOWN(tdo, "tdo_o")
    `LBIST_KNOWN(tdo_oe, "tdo_oe_o")
  endfunction

  // sampled away from both clock edges
  always @(posedge clk) begin
    #(CLK_HALF_PS / 2);
    if (in_reset) check_known("in reset");
    else if (released) check_known("after reset");
    if (released && |seg_iso) tested++;
    if (released && rom_req.valid === 1'b1) requests++;
  end

  initial begin
    rst_n = 1'b1;
    trst_n = 1'b1;
    errors = 0;
    checked = 0;
    tested = 0;
    requests = 0;
    in_reset = 1'b0;
    released = 1'b0;
    post_en = $test$plusargs("post");
    rom_answer = $test$plusargs("rom_answer");

    // Before the reset every register is unknown, so an output that is known here
    // would mean the run did not start from X.
    repeat (4) @(posedge clk);
    #(CLK_HALF_PS / 2);
    if (!$isunknown({logic_ready, qsc_req, pready})) begin
      errors++;
      $display("ERROR: logic_ready_o, qsc_req_o and pready_o known before the reset");
    end

    #(CLK_HALF_PS / 3);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    repeat (2) @(posedge clk);
    in_reset = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    repeat (2) @(posedge tck);

    // release off the clock edges
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge tck);
    trst_n = 1'b1;
    @(negedge clk);
    in_reset = 1'b0;
    released = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);

    $display("%0d samples, segments isolated in %0d, ROM requests %0d, logic_ready_o %b",
             checked, tested, requests, logic_ready);
    if (!post_en && logic_ready !== 1'b1) begin
      errors++;
      $display("ERROR: logic_ready_o did not rise without POST");
    end
    if (post_en && !rom_answer && (requests == 0 || logic_ready !== 1'b0)) begin
      errors++;
      $display("ERROR: POST did not wait for the ROM");
    end
    if (rom_answer && (tested == 0 || logic_ready !== 1'b1 || lbist_err !== 1'b0)) begin
      errors++;
      $display("ERROR: POST did not test the segments and pass");
    end
    if (errors == 0) begin
      $display("TEST lbist_reset_x PASS");
    end else begin
      $display("TEST lbist_reset_x FAIL: %0d errors", errors);
      $error("lbist_reset_x failed");
    end
    $finish;
  end

endmodule
