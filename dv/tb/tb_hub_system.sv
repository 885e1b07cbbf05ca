module tb_hub_system;

  timeunit 1ps; timeprecision 1ps;

  import cmb_hub_pkg::*;

  localparam cmb_hub_cfg_t ROOT_CFG = HUB_CFG_SMALL;
  localparam cmb_hub_cfg_t CHILD_CFG = '{neng: 2, nchild: 1, fuse_words: 16,
                                         idcode: 32'h1CB2_1001};
  localparam int unsigned NPORT = nport(ROOT_CFG);
  localparam int unsigned CPORT = nport(CHILD_CFG);
  localparam int unsigned NENG = CHILD_CFG.neng;
  localparam int unsigned CHILD_PORT = 2 * ROOT_CFG.neng;
  localparam int unsigned NSLOT = NPORT + CPORT;
  localparam int unsigned FAW = fuse_addr_w(ROOT_CFG);
  localparam int unsigned CFAW = fuse_addr_w(CHILD_CFG);

  localparam int unsigned TCK_HALF = 10_000;
  localparam int unsigned CLK_HALF = 1_042;
  localparam int unsigned MAX_REPORTS = 20;

  // memory BIST of engine 0
  localparam cmb_pkg::cmb_cfg_t MCFG = cmb_pkg::CMB_CFG_SMALL;
  localparam int unsigned NH = MCFG.num_hist;
  localparam int unsigned NS = MCFG.num_hash;
  localparam int unsigned NF = MCFG.num_huff;
  localparam int unsigned HD = MCFG.hist_depth;
  localparam int unsigned SD = MCFG.hash_depth;
  localparam int unsigned FD = MCFG.huff_depth;
  localparam int unsigned HW = MCFG.hist_width;
  localparam int unsigned SW = MCFG.hash_width;
  localparam int unsigned FW = MCFG.huff_width;
  localparam int unsigned HAW = cmb_pkg::addr_width(HD);
  localparam int unsigned SAW = cmb_pkg::addr_width(SD);
  localparam int unsigned MFAW = cmb_pkg::addr_width(FD);
  localparam int unsigned NSTREAM = cmb_pkg::NUM_STREAMS_MAX;

  // logic BIST of engine 0
  localparam cmb_lbist_pkg::cmb_lbist_cfg_t LCFG = cmb_lbist_pkg::LBIST_CFG_SMALL;
  localparam int unsigned NSEG = LCFG.num_seg;
  localparam int unsigned NC = LCFG.num_chains;

  // TAP models on the ports without a block, the same table as the case
  function automatic int unsigned slot_model_ir(int unsigned s);
    int unsigned table_ir[10] = '{4, 5, 3, 6, 0, 0, 7, 0, 4, 5};
    return table_ir[s];
  endfunction

  function automatic int unsigned dr_len(int unsigned s);
    return 1 + (5 * s) % 13;
  endfunction

  // clocks and pins
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic tck = 1'b1;
  logic trst_n = 1'b1;
  logic tms = 1'b0;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_oe;

  always #(CLK_HALF) clk = !clk;

  logic [NPORT-1:0] port_tms, port_tdi, port_tdo, port_trst_n;
  logic [NPORT-1:0] port_ready = '1;
  logic [CPORT-1:0] child_tms, child_tdi, child_tdo, child_trst_n;
  logic [CPORT-1:0] child_ready = '1;

  logic [NSLOT-1:0][3:0] slot_state;
  logic [NSLOT-1:0] slot_parked = '0;
  logic [NSLOT-1:0] slot_trst_n;
  int unsigned slot_errors[NSLOT];

  assign slot_trst_n = {child_trst_n, port_trst_n};

  // apb of both hubs, hub 0 the root
  logic [1:0] psel = '0;
  logic [1:0] penable = '0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [1:0][31:0] prdata;
  logic [1:0] pready;
  logic [1:0] pslverr;
  logic [1:0] repair_ready;

  // engine 0 reset, from a flop on clk_i as the reset controller drives it
  logic eng_rst_n = 1'b1;
  logic eng_rst_set = 1'b0;
  bit eng_rst_run = 1'b0;
  always @(posedge clk) if (eng_rst_run) eng_rst_n <= eng_rst_set;

  // root hub
  logic rd_req, rd_ack, rd_err, pg_req, pg_ack, pg_err;
  logic [FAW-1:0] rd_addr, pg_addr;
  logic [31:0] rd_data, pg_data;

  cmb_hub_top #(.CFG(ROOT_CFG)) u_root (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tck_i          (tck),
      .trst_ni        (trst_n),
      .tms_i          (tms),
      .tdi_i          (tdi),
      .tdo_o          (tdo),
      .tdo_oe_o       (tdo_oe),
      .port_tms_o     (port_tms),
      .port_tdi_o     (port_tdi),
      .port_tdo_i     (port_tdo),
      .port_trst_no   (port_trst_n),
      .port_ready_i   (port_ready),
      .psel_i         (psel[0]),
      .penable_i      (penable[0]),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (prdata[0]),
      .pready_o       (pready[0]),
      .pslverr_o      (pslverr[0]),
      .eng_psel_o     (),
      .eng_penable_o  (),
      .eng_pwrite_o   (),
      .eng_paddr_o    (),
      .eng_pwdata_o   (),
      .eng_pstrb_o    (),
      .eng_pprot_o    (),
      .eng_prdata_i   ('0),
      .eng_pready_i   ('0),
      .eng_pslverr_i  ('0),
      .eng_rst_ni     ('0),
      .eng_fuse_req_i ('0),
      .eng_fuse_addr_i('0),
      .eng_fuse_ack_o (),
      .eng_fuse_data_o(),
      .eng_fuse_err_o (),
      .fuse_rd_req_o  (rd_req),
      .fuse_rd_addr_o (rd_addr),
      .fuse_rd_ack_i  (rd_ack),
      .fuse_rd_data_i (rd_data),
      .fuse_rd_err_i  (rd_err),
      .fuse_pg_req_o  (pg_req),
      .fuse_pg_addr_o (pg_addr),
      .fuse_pg_data_o (pg_data),
      .fuse_pg_ack_i  (pg_ack),
      .fuse_pg_err_i  (pg_err),
      .repair_ready_o (repair_ready[0]),
      .irq_o          (),
      .hub_err_o      ()
  );

  cmb_hub_fuse_array #(.WORDS(ROOT_CFG.fuse_words)) u_root_fuse (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_addr),
      .rd_ack_o (rd_ack),
      .rd_data_o(rd_data),
      .rd_err_o (rd_err),
      .pg_req_i (pg_req),
      .pg_addr_i(pg_addr),
      .pg_data_i(pg_data),
      .pg_ack_o (pg_ack),
      .pg_err_o (pg_err)
  );

  // child hub on the root's child port, engine 0 behind it
  logic c_rd_req, c_rd_ack, c_rd_err, c_pg_req, c_pg_ack, c_pg_err;
  logic [CFAW-1:0] c_rd_addr, c_pg_addr;
  logic [31:0] c_rd_data, c_pg_data;
  logic [NENG-1:0] eng_psel;
  logic eng_penable, eng_pwrite;
  logic [ENG_ADDR_W-1:0] eng_paddr;
  logic [31:0] eng_pwdata;
  logic [3:0] eng_pstrb;
  logic [2:0] eng_pprot;
  logic [NENG-1:0][31:0] eng_prdata;
  logic [NENG-1:0] eng_pready, eng_pslverr;
  logic [NENG-1:0] eng_fuse_req, eng_fuse_ack, eng_fuse_err;
  logic [NENG-1:0][MACRO_IDX_W-1:0] eng_fuse_addr;
  logic [NENG-1:0][31:0] eng_fuse_data;

  // engine 1 stays in reset
  assign eng_prdata[1] = '0;
  assign eng_pready[1] = 1'b0;
  assign eng_pslverr[1] = 1'b0;
  assign eng_fuse_req[1] = 1'b0;
  assign eng_fuse_addr[1] = '0;

  cmb_hub_top #(.CFG(CHILD_CFG)) u_child (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tck_i          (tck),
      .trst_ni        (port_trst_n[CHILD_PORT]),
      .tms_i          (port_tms[CHILD_PORT]),
      .tdi_i          (port_tdi[CHILD_PORT]),
      .tdo_o          (port_tdo[CHILD_PORT]),
      .tdo_oe_o       (),
      .port_tms_o     (child_tms),
      .port_tdi_o     (child_tdi),
      .port_tdo_i     (child_tdo),
      .port_trst_no   (child_trst_n),
      .port_ready_i   (child_ready),
      .psel_i         (psel[1]),
      .penable_i      (penable[1]),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'b000),
      .prdata_o       (prdata[1]),
      .pready_o       (pready[1]),
      .pslverr_o      (pslverr[1]),
      .eng_psel_o     (eng_psel),
      .eng_penable_o  (eng_penable),
      .eng_pwrite_o   (eng_pwrite),
      .eng_paddr_o    (eng_paddr),
      .eng_pwdata_o   (eng_pwdata),
      .eng_pstrb_o    (eng_pstrb),
      .eng_pprot_o    (eng_pprot),
      .eng_prdata_i   (eng_prdata),
      .eng_pready_i   (eng_pready),
      .eng_pslverr_i  (eng_pslverr),
      .eng_rst_ni     ({1'b0, eng_rst_n}),
      .eng_fuse_req_i (eng_fuse_req),
      .eng_fuse_addr_i(eng_fuse_addr),
      .eng_fuse_ack_o (eng_fuse_ack),
      .eng_fuse_data_o(eng_fuse_data),
      .eng_fuse_err_o (eng_fuse_err),
      .fuse_rd_req_o  (c_rd_req),
      .fuse_rd_addr_o (c_rd_addr),
      .fuse_rd_ack_i  (c_rd_ack),
      .fuse_rd_data_i (c_rd_data),
      .fuse_rd_err_i  (c_rd_err),
      .fuse_pg_req_o  (c_pg_req),
      .fuse_pg_addr_o (c_pg_addr),
      .fuse_pg_data_o (c_pg_data),
      .fuse_pg_ack_i  (c_pg_ack),
      .fuse_pg_err_i  (c_pg_err),
      .repair_ready_o (repair_ready[1]),
      .irq_o          (),
      .hub_err_o      ()
  );

  cmb_hub_fuse_array #(.WORDS(CHILD_CFG.fuse_words)) u_child_fuse (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_req_i (c_rd_req),
      .rd_addr_i(c_rd_addr),
      .rd_ack_o (c_rd_ack),
      .rd_data_o(c_rd_data),
      .rd_err_o (c_rd_err),
      .pg_req_i (c_pg_req),
      .pg_addr_i(c_pg_addr),
      .pg_data_i(c_pg_data),
      .pg_ack_o (c_pg_ack),
      .pg_err_o (c_pg_err)
  );

  // The stuck cell comes from plusargs, so that the case and the memory
  // BIST model share one definition.
  function automatic bit stuck_cell(input int macro, output int row, output int bit_idx,
                                    output bit value);
    int plus_macro;
    int plus_value;
    if (!$value$plusargs("stuck_macro=%d", plus_macro)) return 1'b0;
    if (!$value$plusargs("stuck_row=%d", row) || !$value$plusargs("stuck_bit=%d", bit_idx)
        || !$value$plusargs("stuck_value=%d", plus_value)) begin
      $display("ERROR stuck_macro given without stuck_row, stuck_bit and stuck_value");
      return 1'b0;
    end
    value = plus_value[0];
    return plus_macro == macro;
  endfunction

  // memory BIST on child port 0
  logic mem_ready;
  logic qsc_req, qsc_ack;
  logic [NSTREAM-1:0] qsc_streams;
  logic qsc_tables;
  logic [NH-1:0] mem_hist_re, mem_hist_we;
  logic [NH-1:0][HAW-1:0] mem_hist_raddr, mem_hist_waddr;
  logic [NH-1:0][HW:0] mem_hist_rdata, mem_hist_wdata;
  logic [NS-1:0] mem_hash_cs, mem_hash_we;
  logic [NS-1:0][SAW-1:0] mem_hash_addr;
  logic [NS-1:0][SW:0] mem_hash_wdata, mem_hash_rdata;
  logic [NF-1:0] mem_huff_cs, mem_huff_we;
  logic [NF-1:0][MFAW-1:0] mem_huff_addr;
  logic [NF-1:0][FW:0] mem_huff_wdata, mem_huff_rdata;

  always_ff @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) qsc_ack <= 1'b0;
    else qsc_ack <= qsc_req;
  end

  cmb_top_small u_mbist (
      .clk_i           (clk),
      .rst_ni          (eng_rst_n),
      .tck_i           (tck),
      .trst_ni         (child_trst_n[0]),
      .post_en_i       (1'b1),
      .post_budget_i   ('0),
      .tms_i           (child_tms[0]),
      .tdi_i           (child_tdi[0]),
      .tdo_o           (child_tdo[0]),
      .tdo_oe_o        (),
      .psel_i          (eng_psel[0]),
      .penable_i       (eng_penable),
      .pwrite_i        (eng_pwrite),
      .paddr_i         (eng_paddr),
      .pwdata_i        (eng_pwdata),
      .pstrb_i         (eng_pstrb),
      .pprot_i         (eng_pprot),
      .prdata_o        (eng_prdata[0]),
      .pready_o        (eng_pready[0]),
      .pslverr_o       (eng_pslverr[0]),
      .fuse_req_o      (eng_fuse_req[0]),
      .fuse_addr_o     (eng_fuse_addr[0]),
      .fuse_ack_i      (eng_fuse_ack[0]),
      .fuse_data_i     (eng_fuse_data[0]),
      .fuse_err_i      (eng_fuse_err[0]),
      .qsc_req_o       (qsc_req),
      .qsc_streams_o   (qsc_streams),
      .qsc_tables_o    (qsc_tables),
      .qsc_ack_i       (qsc_ack),
      .stream_live_i   ('0),
      .ecc_ce_i        ('0),
      .ecc_ue_i        ('0),
      .mem_ready_o     (mem_ready),
      .mce_o           (),
      .stream_fence_o  (),
      .job_retry_o     (),
      .irq_o           (),
      .eng_hist_re_i   ('0),
      .eng_hist_raddr_i('0),
      .eng_hist_rdata_o(),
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
      .eng_hash_rdata_o(),
      .mem_hash_cs_o   (mem_hash_cs),
      .mem_hash_we_o   (mem_hash_we),
      .mem_hash_addr_o (mem_hash_addr),
      .mem_hash_wdata_o(mem_hash_wdata),
      .mem_hash_rdata_i(mem_hash_rdata),
      .eng_huff_cs_i   ('0),
      .eng_huff_we_i   ('0),
      .eng_huff_addr_i ('0),
      .eng_huff_wdata_i('0),
      .eng_huff_rdata_o(),
      .mem_huff_cs_o   (mem_huff_cs),
      .mem_huff_we_o   (mem_huff_we),
      .mem_huff_addr_o (mem_huff_addr),
      .mem_huff_wdata_o(mem_huff_wdata),
      .mem_huff_rdata_i(mem_huff_rdata)
  );

  for (genvar i = 0; i < NH; i++) begin : g_hist
    cmb_sram_2p_model #(.DEPTH(HD), .PW(HW + 1), .AW(HAW)) u_mem (
        .clk_i  (clk),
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
      if (stuck_cell(i, row, bit_idx, value)) u_mem.add_stuck(row, bit_idx, value);
    end
  end

  for (genvar i = 0; i < NS; i++) begin : g_hash
    cmb_sram_1p_model #(.DEPTH(SD), .PW(SW + 1), .AW(SAW)) u_mem (
        .clk_i  (clk),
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
      if (stuck_cell(NH + i, row, bit_idx, value)) u_mem.add_stuck(row, bit_idx, value);
    end
  end

  for (genvar i = 0; i < NF; i++) begin : g_huff
    cmb_sram_1p_model #(.DEPTH(FD), .PW(FW + 1), .AW(MFAW)) u_mem (
        .clk_i  (clk),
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
      if (stuck_cell(NH + NS + i, row, bit_idx, value)) u_mem.add_stuck(row, bit_idx, value);
    end
  end

  // logic BIST on child port neng
  cmb_lbist_pkg::cmb_lbist_rom_req_t rom_req;
  cmb_lbist_pkg::cmb_lbist_rom_rsp_t rom_rsp;
  logic lb_qsc_req, lb_qsc_ack;
  logic [NSEG-1:0] seg_test, seg_clk_en, seg_se, seg_xb, seg_iso, seg_rst_n;
  logic [NC-1:0] scan_in;
  logic [NSEG-1:0][NC-1:0] scan_out;

  cmb_lbist_top #(.CFG(LCFG)) u_lbist (
      .clk_i          (clk),
      .rst_ni         (eng_rst_n),
      .tck_i          (tck),
      .trst_ni        (child_trst_n[NENG]),
      .lbist_post_en_i(1'b0),
      .tms_i          (child_tms[NENG]),
      .tdi_i          (child_tdi[NENG]),
      .tdo_o          (child_tdo[NENG]),
      .tdo_oe_o       (),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        ('0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .prdata_o       (),
      .pready_o       (),
      .pslverr_o      (),
      .rom_req_o      (rom_req),
      .rom_rsp_i      (rom_rsp),
      .qsc_req_o      (lb_qsc_req),
      .qsc_ack_i      (lb_qsc_ack),
      .seg_live_i     ('0),
      .seg_test_o     (seg_test),
      .seg_clk_en_o   (seg_clk_en),
      .seg_se_o       (seg_se),
      .seg_xb_o       (seg_xb),
      .seg_iso_o      (seg_iso),
      .seg_rst_no     (seg_rst_n),
      .scan_in_o      (scan_in),
      .scan_out_i     (scan_out),
      .logic_ready_o  (),
      .lbist_err_o    (),
      .eng_fence_o    (),
      .irq_o          ()
  );

  always_ff @(posedge clk or negedge eng_rst_n) begin
    if (!eng_rst_n) begin
      lb_qsc_ack <= 1'b0;
      rom_rsp <= '0;
    end else begin
      lb_qsc_ack <= lb_qsc_req;
      rom_rsp.valid <= rom_req.valid;
      rom_rsp.err <= 1'b0;
      rom_rsp.data <= '0;
    end
  end

  for (genvar s = 0; s < NSEG; s++) begin : g_seg
    cmb_lbist_seg_model #(
        .NC    (NC),
        .L     (cmb_lbist_pkg::seg_len(LCFG, s)),
        .SEG   (s),
        .XCHAIN(s == 0)
    ) u_seg (
        .clk_i     (clk),
        .test_i    (seg_test[s]),
        .clk_en_i  (seg_clk_en[s]),
        .se_i      (seg_se[s]),
        .xb_i      (seg_xb[s]),
        .iso_i     (seg_iso[s]),
        .rst_ni    (seg_rst_n[s]),
        .eng_rst_ni(eng_rst_n),
        .scan_in_i (scan_in),
        .scan_out_o(scan_out[s]),
        .func_out_o()
    );
  end

  // TAP models on every other port
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    if (slot_model_ir(s) == 0) begin : g_none
      assign slot_state[s] = '0;
      assign slot_errors[s] = 0;
    end else begin : g_tap
      logic tap_tms, tap_tdi, tap_tdo, tap_trst_n;
      if (s < NPORT) begin : g_root_port
        assign tap_tms = port_tms[s];
        assign tap_tdi = port_tdi[s];
        assign tap_trst_n = port_trst_n[s];
        assign port_tdo[s] = tap_tdo;
      end else begin : g_child_port
        assign tap_tms = child_tms[s-NPORT];
        assign tap_tdi = child_tdi[s-NPORT];
        assign tap_trst_n = child_trst_n[s-NPORT];
        assign child_tdo[s-NPORT] = tap_tdo;
      end
      cmb_hub_tap_model #(
          .IR_LEN(slot_model_ir(s)),
          .IDCODE(32'h4000_0001 | s << 12),
          .DR_LEN(dr_len(s))
      ) u_tap (
          .tck_i   (tck),
          .trst_ni (tap_trst_n),
          .tms_i   (tap_tms),
          .tdi_i   (tap_tdi),
          .tdo_o   (tap_tdo),
          .tdo_oe_o(),
          .parked_i(slot_parked[s]),
          .state_o (slot_state[s]),
          .ir_o    (),
          .resets_o(),
          .errors_o(slot_errors[s])
      );
    end
  end

  // checks
  int unsigned errors = 0;
  int unsigned cycles = 0;
  bit done = 1'b0;
  int unsigned max_cycles = 200_000;
  string test_name = "hub_system";
  bit trace;

  function automatic void report(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %0t ps, cycle %0d: %s", $time, cycles, what);
  endfunction

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    return -1;
  endfunction

  task automatic finish();
    int unsigned tap_errors = 0;
    for (int s = 0; s < NSLOT; s++) tap_errors += slot_errors[s];
    if (tap_errors != 0) report($sformatf("%0d errors counted by the port TAP models", tap_errors));
    if (!done)
      $display("TEST %s %s", test_name, errors == 0 ? "PASS" : $sformatf("FAIL (%0d errors)",
                                                                          errors));
    done = 1'b1;
    $finish;
  endtask

  task automatic clk_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apb(input int hub, input bit write, input logic [15:0] addr,
                     input logic [31:0] data, output logic [31:0] rdata, output logic err);
    int unsigned waited = 0;
    @(negedge clk);
    psel[hub] = 1'b1;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable[hub] = 1'b1;
    forever begin
      @(negedge clk);
      if (pready[hub] === 1'b1) break;
      waited++;
      if (waited > 2000) begin
        report($sformatf("APB access to hub %0d at %h: no pready in 2,000 cycles", hub, addr));
        break;
      end
    end
    rdata = prdata[hub];
    err = pslverr[hub];
    @(negedge clk);
    psel = '0;
    penable = '0;
    pwrite = 1'b0;
  endtask

  function automatic void check_ports(string states, string trsts);
    for (int s = 0; s < NSLOT; s++) begin
      int want = hex_digit(states[s]);
      if (want >= 0 && slot_state[s] !== want[3:0])
        report($sformatf("slot %0d: TAP state expected %0d, seen %0d", s, want, slot_state[s]));
      if (slot_trst_n[s] !== (trsts[s] == "1"))
        report($sformatf("slot %0d: port TRST expected %c, seen %b", s, trsts[s],
                         slot_trst_n[s]));
    end
  endfunction

  task automatic tck_cycle(input logic tms_v, input logic tdi_v, input logic tdo_exp,
                           input logic tdo_care, input logic oe_exp, input string states,
                           input string parked, input string trsts);
    tck = 1'b0;
    tms = tms_v;
    tdi = tdi_v;
    for (int s = 0; s < NSLOT; s++) slot_parked[s] = parked[s] == "1";
    #(TCK_HALF / 2);
    if (tdo_care && tdo !== tdo_exp)
      report($sformatf("TMS %b TDI %b: TDO expected %b, seen %b", tms_v, tdi_v, tdo_exp, tdo));
    if (tdo_oe !== oe_exp)
      report($sformatf("tdo_oe_o expected %b, seen %b", oe_exp, tdo_oe));
    check_ports(states, trsts);
    #(TCK_HALF - TCK_HALF / 2);
    tck = 1'b1;
    #(TCK_HALF);
    cycles++;
  endtask

  initial begin
    string path;
    string cmd;
    int fd;
    int unsigned waited;

    trace = $test$plusargs("trace");
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (!$value$plusargs("stim=%s", path)) report("no +stim= given");
    else fd = $fopen(path, "r");
    if (fd == 0) begin
      report($sformatf("cannot open %s", path));
      finish();
    end

    // Every reset and power good falls from high, so that each asynchronous
    // reset sees an edge. TCK runs a few cycles in reset with power good low.
    // A TAP whose TRST comes from a hub may start low with no edge and is then
    // reset only by TCK, so assertions stay off until that has happened.
    $assertoff;
    #1;
    trst_n = 1'b0;
    rst_n = 1'b0;
    eng_rst_n = 1'b0;
    eng_rst_run = 1'b1;
    port_ready = '0;
    child_ready = '0;
    repeat (4) begin
      #(TCK_HALF) tck = 1'b0;
      #(TCK_HALF) tck = 1'b1;
    end
    port_ready = '1;
    child_ready = '1;
    $asserton;
    clk_cycles(8);
    rst_n = 1'b1;
    waited = 0;
    while (repair_ready !== 2'b11) begin
      clk_cycles(1);
      waited++;
      if (waited > 20_000) begin
        report("repair_ready_o not high within 20,000 cycles");
        finish();
      end
    end

    while (!done) begin
      if ($fscanf(fd, "%s", cmd) != 1) begin
        report("vector file ends without E");
        finish();
      end
      if (cycles > max_cycles) begin
        report($sformatf("watchdog: more than %0d TCK cycles", max_cycles));
        finish();
      end
      if (trace && cmd != "C") $display("TRACE %0t ps, cycle %0d: %s", $time, cycles, cmd);
      case (cmd)
        "N": void'($fscanf(fd, "%s", cmd));
        "T": begin
          int count;
          string ir;
          void'($fscanf(fd, "%d", count));
          if (count != NSLOT) report($sformatf("vectors for %0d slots, bench has %0d", count,
                                               NSLOT));
          for (int s = 0; s < count; s++) begin
            void'($fscanf(fd, "%s", ir));
            if (s < NSLOT && ir != (slot_model_ir(s) == 0 ? "-" : $sformatf("%0d",
                                                                            slot_model_ir(s))))
              report($sformatf("slot %0d: vectors for IR %s", s, ir));
          end
        end
        "C": begin
          int tms_v, tdi_v, exp_v, care_v, oe_v;
          string states, parked, trsts;
          void'($fscanf(fd, "%d %d %d %d %d %s %s %s", tms_v, tdi_v, exp_v, care_v, oe_v,
                        states, parked, trsts));
          tck_cycle(tms_v[0], tdi_v[0], exp_v[0], care_v[0], oe_v[0], states, parked, trsts);
        end
        "S": begin
          string states, trsts;
          void'($fscanf(fd, "%s %s", states, trsts));
          check_ports(states, trsts);
        end
        "P": begin
          int hub, port, level;
          void'($fscanf(fd, "%d %d %d", hub, port, level));
          if (hub == 0) port_ready[port] = level[0];
          else child_ready[port] = level[0];
        end
        "D": begin
          int ps;
          void'($fscanf(fd, "%d", ps));
          #(ps);
        end
        "R": begin
          int level;
          void'($fscanf(fd, "%d", level));
          trst_n = level[0];
        end
        "K": begin
          int n;
          void'($fscanf(fd, "%d", n));
          clk_cycles(n);
        end
        "W": begin
          int hub;
          logic [31:0] addr, data, rdata;
          logic err;
          void'($fscanf(fd, "%d %h %h", hub, addr, data));
          apb(hub, 1'b1, addr[15:0], data, rdata, err);
          if (err !== 1'b0) report($sformatf("APB write to hub %0d at %h of %h: PSLVERR", hub,
                                             addr, data));
        end
        "Q": begin
          int hub;
          logic [31:0] addr, want, mask, rdata;
          logic err;
          void'($fscanf(fd, "%d %h %h %h", hub, addr, want, mask));
          apb(hub, 1'b0, addr[15:0], '0, rdata, err);
          if (err !== 1'b0 || (rdata & mask) !== want)
            report($sformatf("APB read of hub %0d at %h: expected %h (mask %h), seen %h, PSLVERR %b",
                             hub, addr, want, mask, rdata, err));
        end
        "U": begin
          int hub, limit;
          logic [31:0] addr, want, mask, rdata;
          logic err;
          void'($fscanf(fd, "%d %h %h %h %d", hub, addr, want, mask, limit));
          waited = 0;
          do begin
            apb(hub, 1'b0, addr[15:0], '0, rdata, err);
            waited++;
          end while ((rdata & mask) !== want && waited < limit);
          if ((rdata & mask) !== want)
            report($sformatf("poll of hub %0d at %h: expected %h (mask %h) in %0d reads, seen %h",
                             hub, addr, want, mask, limit, rdata));
        end
        "G": begin
          int level;
          void'($fscanf(fd, "%d", level));
          @(negedge clk);
          eng_rst_set = level[0];
          clk_cycles(2);
        end
        "M": begin
          int limit;
          void'($fscanf(fd, "%d", limit));
          waited = 0;
          while (mem_ready !== 1'b1 && waited < limit) begin
            clk_cycles(1);
            waited++;
          end
          if (mem_ready !== 1'b1) report($sformatf("mem_ready_o not high in %0d cycles", limit));
          else $display("MEASURE mem_ready cycles %0d", waited);
        end
        "F": begin
          int word;
          logic [31:0] want;
          void'($fscanf(fd, "%d %h", word, want));
          if (u_child_fuse.image[word] !== want)
            report($sformatf("fuse word %0d: expected %h, seen %h", word, want,
                             u_child_fuse.image[word]));
        end
        "E": finish();
        default: begin
          report($sformatf("unknown vector command %s", cmd));
          finish();
        end
      endcase
    end
  end

endmodule
