module cmb_top
  import cmb_pkg::*;
#(
    parameter cmb_cfg_t CFG = CMB_CFG_DEFAULT,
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

  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned HASH_BASE = NH;
  localparam int unsigned HUFF_BASE = NH + CFG.num_hash;

  // collar request types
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

  typedef struct packed {
    logic           cs;
    logic           we;
    logic [AAW-1:0] addr;
    logic [AW-1:0]  data;
  } hash_req_t;

  typedef struct packed {
    logic           cs;
    logic           we;
    logic [AAW-1:0] addr;
    logic [AW:0]    data;
  } hash_mem_req_t;

  typedef struct packed {
    logic           cs;
    logic           we;
    logic [FAW-1:0] addr;
    logic [FW-1:0]  data;
  } huff_req_t;

  typedef struct packed {
    logic           cs;
    logic           we;
    logic [FAW-1:0] addr;
    logic [FW:0]    data;
  } huff_mem_req_t;

  // unit interconnect
  cmb_regs_in_t                                       regs_hw;
  cmb_regs_out_t                                      regs_sw;
  cmb_bus_req_t                                       tap_req;
  logic                                               tap_ack;
  cmb_bus_rsp_t                                       tap_rsp;
  logic          [      STATUS_W-1:0]                 status_word;
  logic          [        DIAG_W-1:0]                 diag_word;

  cmb_remap_t    [            NM-1:0]                 remap;
  logic                                               fuse_busy;
  logic                                               fuse_done;
  logic          [            NM-1:0]                 fuse_err;
  logic                                               fuse_err_evt;

  logic                                               march_start;
  cmb_run_req_t                                       march_run;
  logic          [    MAX_PWIDTH-1:0]                 march_cmp_mask;
  logic                                               march_abort;
  logic                                               march_busy;
  logic                                               march_done;
  logic                                               march_fail;
  logic                                               march_stopped;
  logic                                               march_aborted;
  logic                                               march_software;
  logic          [RUN_FAIL_CNT_W-1:0]                 run_fails;
  cmb_capture_t                                       capture;
  cmb_elem_t     [              15:0]                 prog;
  cmb_op_t       [            NM-1:0]                 op;
  logic          [    MAX_PWIDTH-1:0]                 cmp_mask;
  logic          [            NM-1:0]                 clr;
  logic          [            NM-1:0]                 cap_load;
  logic          [            NM-1:0]                 march_mode;
  cmb_fail_rec_t [            NM-1:0]                 rec;
  cmb_cap_data_t [            NM-1:0]                 cap;

  logic                                               post_busy;
  logic                                               fuse_wait;
  logic                                               post_fail;
  logic                                               post_done_evt;
  logic                                               mem_ready;
  logic                                               wait_release;
  logic                                               sw_busy;
  logic                                               start_ok;

  cmb_mode_e     [            NM-1:0]                 mode;
  logic          [            NM-1:0]                 fail_flag;
  logic          [            NM-1:0][FAIL_CNT_W-1:0] fail_cnt;
  logic          [            NM-1:0]                 proto_err;

  // transparent tester
  logic          [            NH-1:0]                 tt_sel;
  logic          [            NH-1:0]                 tt_start;
  logic          [           HAW-1:0]                 tt_addr;
  logic          [           HAW-1:0]                 tt_last;
  logic          [            NH-1:0]                 tt_stop;
  logic          [            NH-1:0]                 tt_in_word;
  logic          [            NH-1:0]                 tt_idle;
  logic          [            NH-1:0]                 tt_done;
  logic          [            NH-1:0]                 tt_skip;
  logic          [            NH-1:0]                 tt_fail;
  cmb_fail_rec_t [            NH-1:0]                 tt_rec;
  logic          [            NH-1:0]                 tt_block;
  logic                                               tt_active;
  logic          [   MACRO_IDX_W-1:0]                 tt_macro;
  logic          [           HAW-1:0]                 tt_word;
  logic          [            NH-1:0][          15:0] tt_passes;
  logic          [            NH-1:0][           7:0] tt_skips;
  logic          [            NH-1:0][           7:0] tt_fails;
  logic                                               tt_fail_evt;
  logic                                               tt_pass_evt;
  logic                                               tt_pass_start;
  cmb_fail_rec_t                                      tt_lane_rec;
  logic          [   MACRO_IDX_W-1:0]                 tt_lane_macro;

  logic          [            NM-1:0]                 tt_busy;
  logic          [            NM-1:0]                 hold_mask;

  // redundancy analysis
  logic                                               ana_busy;
  cmb_ana_t      [            NM-1:0]                 ana;
  cmb_remap_t    [            NM-1:0]                 proposal;
  cmb_defect_t   [            NM-1:0]                 defect;

  // repair flow
  logic          [            NM-1:0]                 ana_we;
  logic          [            NM-1:0]                 ana_seeded;
  cmb_remap_t    [            NM-1:0]                 pend;
  logic                                               defect_we;
  logic          [   MACRO_IDX_W-1:0]                 defect_macro;
  cmb_defect_t                                        defect_wdata;
  logic          [            NM-1:0]                 rep_pending;
  logic                                               rep_busy;
  logic          [            NM-1:0]                 window;
  logic                                               rep_run_req;
  cmb_run_req_t                                       rep_run;
  logic          [    MAX_PWIDTH-1:0]                 rep_cmp_mask;
  logic                                               rep_run_ack;
  cmb_origin_t   [            NM-1:0]                 origin;
  logic                                               repair_evt;
  logic          [            NM-1:0]                 rep_unrep;

  // run-time scheduling
  logic                                               qsc_timeout_evt;
  logic          [            NM-1:0][           7:0] ecc_cnt;
  logic                                               ecc_evt;
  logic                                               ecc_target_go;
  logic          [   MACRO_IDX_W-1:0]                 ecc_target;
  logic                                               tt_target_pending;
  logic                                               tt_target_go;
  logic          [   MACRO_IDX_W-1:0]                 tt_target;
  logic          [            NM-1:0]                 dropped;
  logic                                               sw_end;
  logic                                               sw_empty;
  logic                                               sw_end_aborted;

  // fault response
  logic          [            NS-1:0]                 fence;
  logic          [            NM-1:0]                 macro_fenced;
  logic                                               fence_evt;

  // access
  cmb_access #(
      .CFG(CFG)
  ) u_access (
      .tck_i        (tck_i),
      .trst_ni      (trst_ni),
      .tms_i        (tms_i),
      .tdi_i        (tdi_i),
      .tdo_o        (tdo_o),
      .tdo_oe_o     (tdo_oe_o),
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bus_req_o    (tap_req),
      .bus_ack_i    (tap_ack),
      .bus_rsp_i    (tap_rsp),
      .status_word_i(status_word),
      .diag_word_i  (diag_word)
  );

  cmb_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .tap_req_i    (tap_req),
      .tap_ack_o    (tap_ack),
      .tap_rsp_o    (tap_rsp),
      .post_budget_i(post_budget_i),
      .hw_i         (regs_hw),
      .sw_o         (regs_sw),
      .irq_o        (irq_o),
      .status_word_o(status_word),
      .diag_word_o  (diag_word)
  );

  // software run result, kept over the automatic runs of the repairs that follow it
  logic sw_fail;
  logic sw_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_fail_q <= 1'b0;
    end else if (march_done && march_software) begin
      sw_fail_q <= march_fail;
    end
  end

  assign sw_fail = (march_done && march_software) ? march_fail : sw_fail_q;

  // register file inputs
  always_comb begin
    regs_hw               = '0;
    regs_hw.run_busy      = sw_busy;
    regs_hw.run_fail      = sw_fail & !sw_empty;
    regs_hw.run_stopped   = march_stopped & !sw_empty;
    regs_hw.run_aborted   = sw_empty ? sw_end_aborted : march_aborted;
    regs_hw.run_done_evt  = (march_done & march_software) | sw_end;
    regs_hw.run_fails     = sw_empty ? '0 : run_fails;
    regs_hw.post_busy     = post_busy;
    regs_hw.post_fail     = post_fail;
    regs_hw.post_done_evt = post_done_evt;
    regs_hw.mem_ready     = mem_ready;
    regs_hw.wait_release  = wait_release;
    // The scheduler leaves its fuse state in the cycle after the load is done. FUSE_BUSY covers
    // that cycle too, so that POST_BUSY is never shown alone when POST is disabled.
    regs_hw.fuse_busy     = fuse_busy | fuse_wait;
    regs_hw.fuse_err_evt  = fuse_err_evt;
    regs_hw.start_ok      = start_ok;
    regs_hw.capture       = capture;
    regs_hw.prog          = prog;
    regs_hw.tt_active     = tt_active;
    regs_hw.tt_macro      = tt_macro;
    regs_hw.tt_word       = TT_WORD_W'(tt_word);
    regs_hw.tt_fail_evt   = tt_fail_evt;
    regs_hw.tt_pass_evt   = tt_pass_evt;
    regs_hw.fence         = fence;
    regs_hw.mce           = mce_o;
    regs_hw.fence_evt     = fence_evt;
    regs_hw.repair_evt    = repair_evt;
    regs_hw.repair_busy   = rep_busy;
    regs_hw.ecc_evt       = ecc_evt;
    regs_hw.qsc_timeout_evt = qsc_timeout_evt;
    for (int h = 0; h < NH; h++) begin
      regs_hw.tt_passes[h] = tt_passes[h];
      regs_hw.tt_skips[h]  = tt_skips[h];
      regs_hw.tt_fails[h]  = tt_fails[h];
    end
    for (int m = 0; m < NM; m++) begin
      regs_hw.fuse_err[m]      = fuse_err[m];
      regs_hw.macro_fail[m]    = fail_flag[m];
      regs_hw.fail_cnt[m]      = fail_cnt[m];
      regs_hw.proto_err_evt[m] = proto_err[m];
      regs_hw.remap[m]         = remap[m];
      regs_hw.ana[m]           = ana[m];
      regs_hw.proposal[m]      = proposal[m];
      regs_hw.origin[m]        = origin[m];
      regs_hw.ecc_cnt[m]       = ecc_cnt[m];
      regs_hw.dropped[m]       = dropped[m];
    end
  end

  // fuse load and repair state
  cmb_repair #(
      .CFG(CFG)
  ) u_repair (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fuse_req_o    (fuse_req_o),
      .fuse_addr_o   (fuse_addr_o),
      .fuse_ack_i    (fuse_ack_i),
      .fuse_data_i   (fuse_data_i),
      .fuse_err_i    (fuse_err_i),
      .remap_o       (remap),
      .busy_o        (fuse_busy),
      .done_o        (fuse_done),
      .fuse_err_o    (fuse_err),
      .fuse_err_evt_o(fuse_err_evt),
      .ana_i         (ana),
      .proposal_i    (proposal),
      .ana_we_i      (ana_we),
      .ana_seeded_i  (ana_seeded),
      .defect_i      (defect),
      .defect_we_o   (defect_we),
      .defect_macro_o(defect_macro),
      .defect_o      (defect_wdata),
      .pend_o        (pend),
      .rec_i         (rec),
      .pending_o     (rep_pending),
      .window_i      (window),
      .tt_busy_i     (tt_busy),
      .ana_busy_i    (ana_busy),
      .rep_busy_o    (rep_busy),
      .run_req_o     (rep_run_req),
      .run_o         (rep_run),
      .run_cmp_mask_o(rep_cmp_mask),
      .run_ack_i     (rep_run_ack),
      .run_done_i    (march_done),
      .origin_o      (origin),
      .repair_evt_o  (repair_evt),
      .unrepairable_o(rep_unrep),
      .restore_we_i  (regs_sw.repair_we),
      .restore_idx_i (regs_sw.repair_idx),
      .restore_i     (regs_sw.repair_wdata)
  );

  // post and run scheduling
  cmb_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .post_en_i       (post_en_i),
      .fuse_done_i     (fuse_done),
      .budget_i        (regs_sw.budget),
      .sw_start_i      (regs_sw.start),
      .sw_run_i        (regs_sw.run),
      .sw_cmp_mask_i   (regs_sw.cmp_mask),
      .sw_abort_i      (regs_sw.abort_run),
      .release_i       (regs_sw.release_mem),
      .lock_i          (regs_sw.lock),
      .march_start_o   (march_start),
      .march_run_o     (march_run),
      .march_cmp_mask_o(march_cmp_mask),
      .march_abort_o   (march_abort),
      .march_busy_i    (march_busy),
      .march_done_i    (march_done),
      .march_fail_i    (march_fail),
      .march_software_i(march_software),
      .ana_busy_i      (ana_busy),
      .ana_we_i        (ana_we),
      .tt_busy_i       (tt_busy),
      .hold_mask_o     (hold_mask),
      .qsc_req_o       (qsc_req_o),
      .qsc_streams_o   (qsc_streams_o),
      .qsc_tables_o    (qsc_tables_o),
      .qsc_ack_i       (qsc_ack_i),
      .stream_live_i   (stream_live_i),
      .qsc_timeout_i   (regs_sw.qsc_timeout),
      .qsc_timeout_evt_o(qsc_timeout_evt),
      .slice_period_i  (regs_sw.slice_period),
      .slice_period_we_i(regs_sw.slice_period_we),
      .ecc_ce_i        (ecc_ce_i[NM-1:0]),
      .ecc_ue_i        (ecc_ue_i[NM-1:0]),
      .ecc_thresh_i    (regs_sw.ecc_thresh),
      .ecc_cnt_o       (ecc_cnt),
      .ecc_evt_o       (ecc_evt),
      .tt_sweep_i      (regs_sw.tt_sweep),
      .tt_target_pending_i(tt_target_pending),
      .sw_target_go_i  (regs_sw.tt_target_go),
      .tt_active_i     (tt_active),
      .tt_macro_i      (tt_macro),
      .tt_pass_evt_i   (tt_pass_evt),
      .ecc_target_go_o (ecc_target_go),
      .ecc_target_o    (ecc_target),
      .rep_pending_i   (rep_pending),
      .rep_busy_i      (rep_busy),
      .window_o        (window),
      .rep_run_req_i   (rep_run_req),
      .rep_run_i       (rep_run),
      .rep_cmp_mask_i  (rep_cmp_mask),
      .rep_run_ack_o   (rep_run_ack),
      .post_busy_o     (post_busy),
      .fuse_wait_o     (fuse_wait),
      .post_fail_o     (post_fail),
      .post_done_evt_o (post_done_evt),
      .mem_ready_o     (mem_ready),
      .wait_release_o  (wait_release),
      .sw_busy_o       (sw_busy),
      .start_ok_o      (start_ok),
      .dropped_o       (dropped),
      .sw_end_o        (sw_end),
      .sw_empty_o      (sw_empty),
      .sw_end_aborted_o(sw_end_aborted)
  );

  assign mem_ready_o = mem_ready;

  // march engine
  cmb_march #(
      .CFG(CFG)
  ) u_march (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .prog_we_i   (regs_sw.prog_we),
      .prog_idx_i  (regs_sw.prog_idx),
      .prog_wdata_i(regs_sw.prog_wdata),
      .prog_o      (prog),
      .start_i     (march_start),
      .run_i       (march_run),
      .cmp_mask_i  (march_cmp_mask),
      .abort_i     (march_abort),
      .busy_o      (march_busy),
      .done_o      (march_done),
      .fail_o      (march_fail),
      .stopped_o   (march_stopped),
      .aborted_o   (march_aborted),
      .software_o  (march_software),
      .run_fails_o (run_fails),
      .capture_o   (capture),
      .op_o        (op),
      .cmp_mask_o  (cmp_mask),
      .clr_o       (clr),
      .cap_load_o  (cap_load),
      .march_mode_o(march_mode),
      .rec_i       (rec),
      .cap_i       (cap)
  );

  // collar modes
  // A fenced history macro stays in transparent mode while its word engine holds a word, because
  // the macro could otherwise keep the inverted word of the test. It is fenced from the cycle
  // after the word ends, while the tester still waits for the check of that word.
  always_comb begin
    for (int m = 0; m < NM; m++) begin
      if (march_mode[m] || !mem_ready) begin
        mode[m] = MODE_MARCH;
      end else if (m < NH && tt_sel[m%NH] && !(macro_fenced[m] && !tt_in_word[m%NH])) begin
        mode[m] = MODE_TRANSP;
      end else if (macro_fenced[m]) begin
        mode[m] = MODE_FENCED;
      end else begin
        mode[m] = MODE_FUNC;
      end
    end
  end

  // transparent tester
  // a software TARGET_GO goes first, the scheduler's waits for a free cycle
  assign tt_target_go = regs_sw.tt_target_go | ecc_target_go;
  assign tt_target    = regs_sw.tt_target_go ? regs_sw.tt_target : ecc_target;

  assign tt_block = march_mode[NH-1:0] | hold_mask[NH-1:0] | macro_fenced[NH-1:0];

  always_comb begin
    tt_busy         = '0;
    tt_busy[NH-1:0] = tt_sel;
  end

  cmb_transparent #(
      .CFG(CFG)
  ) u_transparent (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sweep_i          (regs_sw.tt_sweep),
      .target_i         (tt_target),
      .target_go_i      (tt_target_go),
      .target_pending_o (tt_target_pending),
      .lo_i             (regs_sw.tt_lo[HAW-1:0]),
      .hi_i             (regs_sw.tt_hi[HAW-1:0]),
      .mem_ready_i      (mem_ready),
      .block_i          (tt_block),
      .sel_o            (tt_sel),
      .tt_start_o       (tt_start),
      .tt_addr_o        (tt_addr),
      .tt_last_o        (tt_last),
      .tt_stop_o        (tt_stop),
      .tt_idle_i        (tt_idle),
      .tt_done_i        (tt_done),
      .tt_skip_i        (tt_skip),
      .tt_fail_i        (tt_fail),
      .tt_rec_i         (tt_rec),
      .active_o         (tt_active),
      .macro_o          (tt_macro),
      .word_o           (tt_word),
      .passes_o         (tt_passes),
      .skips_o          (tt_skips),
      .fails_o          (tt_fails),
      .fail_evt_o       (tt_fail_evt),
      .pass_evt_o       (tt_pass_evt),
      .rec_o            (tt_lane_rec),
      .pass_start_o     (tt_pass_start),
      .rec_macro_o      (tt_lane_macro)
  );

  // redundancy analysis of logical runs to completion
  cmb_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_start_i    (march_start),
      .run_mask_i     (march_run.mask[NM-1:0]),
      .run_analyzed_i (!march_run.phys && !march_run.stop_on_fail),
      .rec_i          (rec),
      .run_done_i     (march_done),
      .run_aborted_i  (march_done && march_aborted && march_software),
      .remap_i        (remap),
      .pend_i         (pend),
      .defect_we_i    (defect_we),
      .defect_macro_i (defect_macro),
      .defect_i       (defect_wdata),
      .tt_pass_start_i(tt_pass_start),
      .tt_macro_i     (tt_macro),
      .tt_rec_i       (tt_lane_rec),
      .tt_pass_end_i  (tt_pass_evt),
      .defect_o       (defect),
      .busy_o         (ana_busy),
      .ana_o          (ana),
      .ana_we_o       (ana_we),
      .ana_seeded_o   (ana_seeded),
      .proposal_o     (proposal)
  );

  // fault response
  cmb_fault #(
      .CFG(CFG)
  ) u_fault (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .unrepairable_i(rep_unrep),
      .fence_set_we_i(regs_sw.fence_set_we),
      .fence_set_i   (regs_sw.fence_set),
      .fence_clr_we_i(regs_sw.fence_clr_we),
      .fence_clr_i   (regs_sw.fence_clr),
      .mce_clr_i     (regs_sw.mce_clr),
      .mem_ready_i   (mem_ready),
      .fence_o       (fence),
      .macro_fenced_o(macro_fenced),
      .mce_o         (mce_o),
      .job_retry_o   (job_retry_o),
      .fence_evt_o   (fence_evt)
  );

  assign stream_fence_o = fence;

  // history collars
  for (genvar i = 0; i < NH; i++) begin : g_hist
    hist_rd_req_t     eng_rd;
    hist_wr_req_t     eng_wr;
    hist_rd_req_t     mem_rd;
    hist_mem_wr_req_t mem_wr;

    assign eng_rd.re   = eng_hist_re_i[i];
    assign eng_rd.addr = eng_hist_raddr_i[i];
    assign eng_wr.we   = eng_hist_we_i[i];
    assign eng_wr.addr = eng_hist_waddr_i[i];
    assign eng_wr.data = eng_hist_wdata_i[i];

    cmb_collar_2p #(
        .CFG         (CFG),
        .DEPTH       (CFG.hist_depth),
        .WIDTH       (HW),
        .eng_rd_req_t(hist_rd_req_t),
        .eng_wr_req_t(hist_wr_req_t),
        .mem_rd_req_t(hist_rd_req_t),
        .mem_wr_req_t(hist_mem_wr_req_t)
    ) u_collar (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .mode_i     (mode[i]),
        .remap_i    (remap[i]),
        .op_i       (op[i]),
        .cmp_mask_i (cmp_mask),
        .clr_i      (clr[i]),
        .cap_load_i (cap_load[i]),
        .eng_rd_i   (eng_rd),
        .eng_rdata_o(eng_hist_rdata_o[i]),
        .eng_wr_i   (eng_wr),
        .mem_rd_o   (mem_rd),
        .mem_rdata_i(mem_hist_rdata_i[i]),
        .mem_wr_o   (mem_wr),
        .rec_o      (rec[i]),
        .cap_o      (cap[i]),
        .fail_flag_o(fail_flag[i]),
        .fail_cnt_o (fail_cnt[i]),
        .proto_err_o(proto_err[i]),
        .tt_start_i (tt_start[i]),
        .tt_addr_i  (tt_addr),
        .tt_last_i  (tt_last),
        .tt_stop_i  (tt_stop[i]),
        .tt_in_word_o(tt_in_word[i]),
        .tt_idle_o  (tt_idle[i]),
        .tt_done_o  (tt_done[i]),
        .tt_skip_o  (tt_skip[i]),
        .tt_fail_o  (tt_fail[i]),
        .tt_rec_o   (tt_rec[i])
    );

    assign mem_hist_re_o[i]    = mem_rd.re;
    assign mem_hist_raddr_o[i] = mem_rd.addr;
    assign mem_hist_we_o[i]    = mem_wr.we;
    assign mem_hist_waddr_o[i] = mem_wr.addr;
    assign mem_hist_wdata_o[i] = mem_wr.data;
  end

  // hash head collars
  if (CFG.num_hash == 0) begin : g_no_hash
    assign eng_hash_rdata_o = '0;
    assign mem_hash_cs_o    = '0;
    assign mem_hash_we_o    = '0;
    assign mem_hash_addr_o  = '0;
    assign mem_hash_wdata_o = '0;
  end
  for (genvar i = 0; i < CFG.num_hash; i++) begin : g_hash
    hash_req_t     eng;
    hash_mem_req_t mem;

    assign eng.cs   = eng_hash_cs_i[i];
    assign eng.we   = eng_hash_we_i[i];
    assign eng.addr = eng_hash_addr_i[i];
    assign eng.data = eng_hash_wdata_i[i];

    cmb_collar_1p #(
        .CFG      (CFG),
        .DEPTH    (CFG.hash_depth),
        .WIDTH    (AW),
        .eng_req_t(hash_req_t),
        .mem_req_t(hash_mem_req_t)
    ) u_collar (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .mode_i     (mode[HASH_BASE+i]),
        .remap_i    (remap[HASH_BASE+i]),
        .op_i       (op[HASH_BASE+i]),
        .cmp_mask_i (cmp_mask),
        .clr_i      (clr[HASH_BASE+i]),
        .cap_load_i (cap_load[HASH_BASE+i]),
        .eng_i      (eng),
        .eng_rdata_o(eng_hash_rdata_o[i]),
        .mem_o      (mem),
        .mem_rdata_i(mem_hash_rdata_i[i]),
        .rec_o      (rec[HASH_BASE+i]),
        .cap_o      (cap[HASH_BASE+i]),
        .fail_flag_o(fail_flag[HASH_BASE+i]),
        .fail_cnt_o (fail_cnt[HASH_BASE+i]),
        .proto_err_o(proto_err[HASH_BASE+i])
    );

    assign mem_hash_cs_o[i]    = mem.cs;
    assign mem_hash_we_o[i]    = mem.we;
    assign mem_hash_addr_o[i]  = mem.addr;
    assign mem_hash_wdata_o[i] = mem.data;
  end

  // huffman collars
  if (CFG.num_huff == 0) begin : g_no_huff
    assign eng_huff_rdata_o = '0;
    assign mem_huff_cs_o    = '0;
    assign mem_huff_we_o    = '0;
    assign mem_huff_addr_o  = '0;
    assign mem_huff_wdata_o = '0;
  end
  for (genvar i = 0; i < CFG.num_huff; i++) begin : g_huff
    huff_req_t     eng;
    huff_mem_req_t mem;

    assign eng.cs   = eng_huff_cs_i[i];
    assign eng.we   = eng_huff_we_i[i];
    assign eng.addr = eng_huff_addr_i[i];
    assign eng.data = eng_huff_wdata_i[i];

    cmb_collar_1p #(
        .CFG      (CFG),
        .DEPTH    (CFG.huff_depth),
        .WIDTH    (FW),
        .eng_req_t(huff_req_t),
        .mem_req_t(huff_mem_req_t)
    ) u_collar (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .mode_i     (mode[HUFF_BASE+i]),
        .remap_i    (remap[HUFF_BASE+i]),
        .op_i       (op[HUFF_BASE+i]),
        .cmp_mask_i (cmp_mask),
        .clr_i      (clr[HUFF_BASE+i]),
        .cap_load_i (cap_load[HUFF_BASE+i]),
        .eng_i      (eng),
        .eng_rdata_o(eng_huff_rdata_o[i]),
        .mem_o      (mem),
        .mem_rdata_i(mem_huff_rdata_i[i]),
        .rec_o      (rec[HUFF_BASE+i]),
        .cap_o      (cap[HUFF_BASE+i]),
        .fail_flag_o(fail_flag[HUFF_BASE+i]),
        .fail_cnt_o (fail_cnt[HUFF_BASE+i]),
        .proto_err_o(proto_err[HUFF_BASE+i])
    );

    assign mem_huff_cs_o[i]    = mem.cs;
    assign mem_huff_we_o[i]    = mem.we;
    assign mem_huff_addr_o[i]  = mem.addr;
    assign mem_huff_wdata_o[i] = mem.data;
  end

`ifndef SYNTHESIS
  // assertions
  a_ready_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_ready_o |=> mem_ready_o);
  a_no_start_before_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_sw.start |-> start_ok);
  a_start_ok_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !post_busy && !regs_hw.fuse_busy && !sw_busy |-> start_ok);
  a_no_post_busy_without_post :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !post_en_i && post_busy |-> regs_hw.fuse_busy);
  for (genvar h = 0; h < NH; h++) begin : g_tt_checks
    a_no_march_in_transparent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(march_mode[h] && tt_sel[h]));
    a_fenced_not_picked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     macro_fenced[h] && !tt_sel[h] |=> !tt_sel[h]);
    a_fenced_after_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mode[h] == MODE_TRANSP && macro_fenced[h] |-> tt_in_word[h]);
    a_no_remap_in_transparent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     tt_sel[h] || !tt_idle[h] |=> $stable(remap[h]));
  end
  for (genvar m = 0; m < NM; m++) begin : g_fence_checks
    a_fenced_mode :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     macro_fenced[m] && mem_ready && !march_mode[m] && !(m < NH && tt_sel[m%NH])
                     |-> mode[m] == MODE_FENCED);
  end
  a_tt_record_macro :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tt_lane_rec.fail |-> tt_lane_macro == tt_macro);
`endif

endmodule
