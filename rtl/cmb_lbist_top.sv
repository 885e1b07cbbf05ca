module cmb_lbist_top
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type rom_req_t = cmb_lbist_rom_req_t,
    parameter type rom_rsp_t = cmb_lbist_rom_rsp_t,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned NC = CFG.num_chains
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,
    input logic lbist_post_en_i,

    // tap
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,

    // apb
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // test-data rom
    output rom_req_t rom_req_o,
    input  rom_rsp_t rom_rsp_i,

    // job scheduler
    output logic            qsc_req_o,
    input  logic            qsc_ack_i,
    input  logic [NSEG-1:0] seg_live_i,

    // engine segments
    output logic [NSEG-1:0]         seg_test_o,
    output logic [NSEG-1:0]         seg_clk_en_o,
    output logic [NSEG-1:0]         seg_se_o,
    output logic [NSEG-1:0]         seg_xb_o,
    output logic [NSEG-1:0]         seg_iso_o,
    output logic [NSEG-1:0]         seg_rst_no,
    output logic [  NC-1:0]         scan_in_o,
    input  logic [NSEG-1:0][NC-1:0] scan_out_i,

    // results
    output logic logic_ready_o,
    output logic lbist_err_o,
    output logic eng_fence_o,
    output logic irq_o
);

  localparam int unsigned FREE_W = $clog2(CFG.fifo_depth + 1);
  localparam int unsigned STATUS_W = 16;

  // register file
  cmb_pkg::cmb_bus_req_t                                  bus_req;
  logic                                                   bus_ack;
  cmb_pkg::cmb_bus_rsp_t                                  bus_rsp;
  logic                  [ STATUS_W-1:0]                  status_word;
  cmb_lbist_regs_in_t                                     regs_in;
  cmb_lbist_regs_out_t                                    regs_out;

  // scheduler and run control
  cmb_lbist_run_req_t                                     run_req;
  logic                                                   hold_release;
  logic                                                   ctrl_busy;
  cmb_lbist_result_t                                      ctrl_result;
  logic                                                   ctrl_result_last;
  logic                                                   ctrl_run_end;
  cmb_lbist_result_t                                      sched_result;
  logic                                                   post_busy;
  logic                                                   post_done_evt;
  logic                                                   window;
  logic                                                   slice_busy;
  logic                                                   defer_inc;
  logic                                                   defer_evt;
  logic                                                   timeout_evt;
  logic                  [  MAX_SEG-1:0][ENTRY_IDX_W-1:0] next_entry;
  logic                                                   test_busy;
  logic                  [SEG_IDX_W-1:0]                  test_seg;
  logic                                                   dump_busy;

  // pattern datapath
  cmb_lbist_seq_cmd_t                                     seq_cmd;
  logic                                                   seq_abort;
  logic                                                   seq_end;
  logic                                                   seq_aborted;
  logic                                                   prpg_step;
  logic                                                   strobe_unload;
  logic                                                   strobe_dump;
  logic                                                   strobe_last;
  logic                  [    LEN_W-1:0]                  strobe_index;
  logic                                                   sig_valid;
  logic                  [MAX_SIG_W-1:0]                  signature;
  logic                                                   sig_match;
  logic                                                   dump_push;
  logic                  [    LEN_W-1:0]                  dump_index;
  logic                  [       NC-1:0]                  dump_slice;
  logic                                                   dump_flush;
  logic                                                   dump_empty;
  logic                  [   FREE_W-1:0]                  dump_free;
  cmb_lbist_dump_head_t                                   dump_head;

  // tap and bridge
  cmb_lbist_access #(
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
      .bus_req_o    (bus_req),
      .bus_ack_i    (bus_ack),
      .bus_rsp_i    (bus_rsp),
      .status_word_i(status_word)
  );

  // registers
  always_comb begin
    regs_in               = '0;
    regs_in.result        = sched_result;
    regs_in.post_busy     = post_busy;
    regs_in.logic_ready   = logic_ready_o;
    regs_in.post_done_evt = post_done_evt;
    regs_in.window        = window;
    regs_in.slice_busy    = slice_busy;
    regs_in.test_busy     = test_busy;
    regs_in.test_seg      = test_seg;
    regs_in.dump_busy     = dump_busy;
    regs_in.defer_inc     = defer_inc;
    regs_in.defer_evt     = defer_evt;
    regs_in.timeout_evt   = timeout_evt;
    regs_in.next_entry    = next_entry;
    regs_in.dump          = dump_head;
  end

  cmb_lbist_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .tap_req_i         (bus_req),
      .tap_ack_o         (bus_ack),
      .tap_rsp_o         (bus_rsp),
      .hw_i              (regs_in),
      .ctrl_result_i     (ctrl_result),
      .ctrl_result_last_i(ctrl_result_last),
      .sw_o              (regs_out),
      .lbist_err_o       (lbist_err_o),
      .eng_fence_o       (eng_fence_o),
      .irq_o             (irq_o),
      .status_word_o     (status_word)
  );

  // post, slices and software runs
  cmb_lbist_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lbist_post_en_i   (lbist_post_en_i),
      .regs_i            (regs_out),
      .result_o          (sched_result),
      .post_busy_o       (post_busy),
      .post_done_evt_o   (post_done_evt),
      .window_o          (window),
      .slice_busy_o      (slice_busy),
      .defer_inc_o       (defer_inc),
      .defer_evt_o       (defer_evt),
      .timeout_evt_o     (timeout_evt),
      .next_entry_o      (next_entry),
      .run_req_o         (run_req),
      .hold_release_o    (hold_release),
      .ctrl_busy_i       (ctrl_busy),
      .ctrl_result_i     (ctrl_result),
      .ctrl_result_last_i(ctrl_result_last),
      .ctrl_run_end_i    (ctrl_run_end),
      .qsc_req_o         (qsc_req_o),
      .qsc_ack_i         (qsc_ack_i),
      .seg_live_i        (seg_live_i),
      .logic_ready_o     (logic_ready_o)
  );

  // entry fetch and the test sequence
  cmb_lbist_ctrl #(
      .CFG      (CFG),
      .rom_req_t(rom_req_t),
      .rom_rsp_t(rom_rsp_t)
  ) u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_req_i     (run_req),
      .abort_i       (regs_out.abort),
      .hold_release_i(hold_release),
      .busy_o        (ctrl_busy),
      .result_o      (ctrl_result),
      .result_last_o (ctrl_result_last),
      .run_end_o     (ctrl_run_end),
      .test_busy_o   (test_busy),
      .test_seg_o    (test_seg),
      .dump_busy_o   (dump_busy),
      .entry_regs_i  (regs_out.entry),
      .rom_req_o     (rom_req_o),
      .rom_rsp_i     (rom_rsp_i),
      .seq_cmd_o     (seq_cmd),
      .seq_abort_o   (seq_abort),
      .seq_end_i     (seq_end),
      .seq_aborted_i (seq_aborted),
      .sig_valid_i   (sig_valid),
      .signature_i   (signature),
      .sig_match_i   (sig_match),
      .dump_empty_i  (dump_empty),
      .dump_flush_o  (dump_flush),
      .seg_test_o    (seg_test_o),
      .seg_xb_o      (seg_xb_o),
      .seg_iso_o     (seg_iso_o),
      .seg_rst_no    (seg_rst_no)
  );

  // pattern timing
  cmb_lbist_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_i          (seq_cmd),
      .abort_i        (seq_abort),
      .end_o          (seq_end),
      .aborted_o      (seq_aborted),
      .seg_se_o       (seg_se_o),
      .seg_clk_en_o   (seg_clk_en_o),
      .prpg_step_o    (prpg_step),
      .strobe_unload_o(strobe_unload),
      .strobe_dump_o  (strobe_dump),
      .strobe_last_o  (strobe_last),
      .strobe_index_o (strobe_index),
      .dump_free_i    (dump_free)
  );

  // pattern source
  cmb_lbist_prpg #(
      .CFG(CFG)
  ) u_prpg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (seq_cmd.valid),
      .seed_i   (seq_cmd.seed),
      .step_i   (prpg_step),
      .scan_in_o(scan_in_o)
  );

  // response compaction
  cmb_lbist_misr #(
      .CFG(CFG)
  ) u_misr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_i          (seq_cmd),
      .scan_out_i     (scan_out_i),
      .strobe_unload_i(strobe_unload),
      .strobe_dump_i  (strobe_dump),
      .strobe_last_i  (strobe_last),
      .strobe_index_i (strobe_index),
      .dump_push_o    (dump_push),
      .dump_index_o   (dump_index),
      .dump_slice_o   (dump_slice),
      .sig_valid_o    (sig_valid),
      .signature_o    (signature),
      .sig_match_o    (sig_match)
  );

  // dump fifo
  cmb_lbist_dump #(
      .CFG(CFG)
  ) u_dump (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (dump_push),
      .push_index_i(dump_index),
      .push_slice_i(dump_slice),
      .pop_i       (regs_out.dump_pop),
      .head_o      (dump_head),
      .flush_i     (dump_flush),
      .empty_o     (dump_empty),
      .free_o      (dump_free)
  );

endmodule
