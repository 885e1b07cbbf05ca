module tb_reset_x;

  timeunit 1ps; timeprecision 1ps;

  import cmb_pkg::*;

  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NA = CFG.num_hash;
  localparam int unsigned NF = CFG.num_huff;
  localparam int unsigned HAW = addr_width(CFG.hist_depth);
  localparam int unsigned AAW = addr_width(CFG.hash_depth);
  localparam int unsigned FAW = addr_width(CFG.huff_depth);
  localparam int unsigned HW = CFG.hist_width;
  localparam int unsigned AW = CFG.hash_width;
  localparam int unsigned FW = CFG.huff_width;
  localparam int unsigned NS = NUM_STREAMS_MAX;
  localparam int unsigned NMP = num_macros(CFG);
  localparam int unsigned CLK_HALF_PS = 1042;
  localparam int unsigned TCK_HALF_PS = 10000;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 4000;

  logic clk;
  logic tck;
  logic rst_n;
  logic trst_n;
  bit in_reset;
  bit fuse_answer;
  logic fuse_ack;
  bit released;
  int unsigned errors;
  int unsigned checked;
  int unsigned active;

  logic tdo;
  logic tdo_oe;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic fuse_req;
  logic [MACRO_IDX_W-1:0] fuse_addr;
  logic qsc_req;
  logic [NS-1:0] qsc_streams;
  logic qsc_tables;
  logic mem_ready;
  logic mce;
  logic [NS-1:0] stream_fence;
  logic [NS-1:0] job_retry;
  logic irq;
  logic [NH-1:0][HW-1:0] eng_hist_rdata;
  logic [NH-1:0] mem_hist_re;
  logic [NH-1:0][HAW-1:0] mem_hist_raddr;
  logic [NH-1:0] mem_hist_we;
  logic [NH-1:0][HAW-1:0] mem_hist_waddr;
  logic [NH-1:0][HW:0] mem_hist_wdata;
  logic [NA-1:0][AW-1:0] eng_hash_rdata;
  logic [NA-1:0] mem_hash_cs;
  logic [NA-1:0] mem_hash_we;
  logic [NA-1:0][AAW-1:0] mem_hash_addr;
  logic [NA-1:0][AW:0] mem_hash_wdata;
  logic [NF-1:0][FW-1:0] eng_huff_rdata;
  logic [NF-1:0] mem_huff_cs;
  logic [NF-1:0] mem_huff_we;
  logic [NF-1:0][FAW-1:0] mem_huff_addr;
  logic [NF-1:0][FW:0] mem_huff_wdata;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = !clk;
  end

  initial begin
    tck = 1'b0;
    #(TCK_HALF_PS / 3);
    forever #(TCK_HALF_PS) tck = !tck;
  end

  // Every input but the resets is held at a fixed value. With +fuse_answer the fuse
  // requests get a blank word, so that POST runs and the macro ports move.
  always @(posedge clk) fuse_ack <= fuse_answer && fuse_req === 1'b1 && !fuse_ack;

  cmb_top_small dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tck_i           (tck),
      .trst_ni         (trst_n),
      .post_en_i       (1'b1),
      .post_budget_i   ('0),
      .tms_i           (1'b0),
      .tdi_i           (1'b0),
      .tdo_o           (tdo),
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
      .fuse_data_i     ('0),
      .fuse_err_i      (1'b0),
      .qsc_req_o       (qsc_req),
      .qsc_streams_o   (qsc_streams),
      .qsc_tables_o    (qsc_tables),
      .qsc_ack_i       (1'b0),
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
      .mem_hist_rdata_i('0),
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
      .mem_hash_rdata_i('0),
      .eng_huff_cs_i   ('0),
      .eng_huff_we_i   ('0),
      .eng_huff_addr_i ('0),
      .eng_huff_wdata_i('0),
      .eng_huff_rdata_o(eng_huff_rdata),
      .mem_huff_cs_o   (mem_huff_cs),
      .mem_huff_we_o   (mem_huff_we),
      .mem_huff_addr_o (mem_huff_addr),
      .mem_huff_wdata_o(mem_huff_wdata),
      .mem_huff_rdata_i('0)
  );

  // control outputs by name
  function automatic void report(string phase, string name, string value);
    errors++;
    if (errors <= 20) $display("ERROR %0t ps, %s: %s is %s", $time, phase, name, value);
  endfunction

  `define CMB_KNOWN(SIGNAL, NAME) \
    if ($isunknown(SIGNAL)) report(phase, NAME, $sformatf("%b", SIGNAL));

  function automatic void check_known(string phase);
    checked++;
    `CMB_KNOWN(mem_ready, "mem_ready_o")
    `CMB_KNOWN(mce, "mce_o")
    `CMB_KNOWN(stream_fence, "stream_fence_o")
    `CMB_KNOWN(job_retry, "job_retry_o")
    `CMB_KNOWN(irq, "irq_o")
    `CMB_KNOWN(qsc_req, "qsc_req_o")
    `CMB_KNOWN(qsc_streams, "qsc_streams_o")
    `CMB_KNOWN(qsc_tables, "qsc_tables_o")
    `CMB_KNOWN(fuse_req, "fuse_req_o")
    `CMB_KNOWN(pready, "pready_o")
    `CMB_KNOWN(pslverr, "pslverr_o")
    `CMB_KNOWN(prdata, "prdata_o")
    `CMB_KNOWN(tdo, "tdo_o")
    `CMB_KNOWN(tdo_oe, "tdo_oe_o")
    `CMB_KNOWN(mem_hist_re, "mem_hist_re_o")
    `CMB_KNOWN(mem_hist_we, "mem_hist_we_o")
    `CMB_KNOWN(mem_hash_cs, "mem_hash_cs_o")
    `CMB_KNOWN(mem_hash_we, "mem_hash_we_o")
    `CMB_KNOWN(mem_huff_cs, "mem_huff_cs_o")
    `CMB_KNOWN(mem_huff_we, "mem_huff_we_o")
  endfunction

  // sampled away from both clock edges
  always @(posedge clk) begin
    #(CLK_HALF_PS / 2);
    if (in_reset) check_known("in reset");
    else if (released) check_known("after reset");
    if (released && (|{mem_hist_re, mem_hist_we, mem_hash_cs, mem_huff_cs})) active++;
  end

  initial begin
    rst_n = 1'b1;
    trst_n = 1'b1;
    errors = 0;
    checked = 0;
    active = 0;
    in_reset = 1'b0;
    released = 1'b0;
    fuse_answer = $test$plusargs("fuse_answer");
    fuse_ack = 1'b0;

    // Before the reset every register is unknown, so an output that is known here
    // would mean the run did not start from X.
    repeat (4) @(posedge clk);
    #(CLK_HALF_PS / 2);
    if (!$isunknown({mem_ready, fuse_req, pready})) begin
      errors++;
      $display("ERROR: mem_ready_o, fuse_req_o and pready_o known before the reset");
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

    $display("%0d samples, macros active in %0d, fuse_req_o %b, mem_ready_o %b", checked, active,
             fuse_req, mem_ready);
    if (fuse_answer && (active == 0 || mem_ready !== 1'b1)) begin
      errors++;
      $display("ERROR: POST did not run over the macros");
    end
    if (errors == 0) begin
      $display("TEST reset_x PASS");
    end else begin
      $display("TEST reset_x FAIL: %0d unknown outputs", errors);
      $error("reset_x failed");
    end
    $finish;
  end

endmodule
