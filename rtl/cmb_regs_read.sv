module cmb_regs_read #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NUM_MACROS = cmb_pkg::num_macros(CFG)
) (
    input  cmb_regs_pkg::read_sel_t                                sel_i,
    // the events and the busy flags of the units are not read here
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_pkg::cmb_regs_in_t                                  hw_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                   run_active_i,
    input  logic                                                   post_active_i,
    // register state
    input  logic                                                   lock_i,
    input  logic                    [                         2:0] run_cfg_i,
    input  logic                    [cmb_regs_pkg::NUM_EVENTS-1:0] event_i,
    input  logic                    [cmb_regs_pkg::NUM_EVENTS-1:0] irq_en_i,
    input  logic                    [       cmb_pkg::BUDGET_W-1:0] budget_i,
    input  logic                    [              NUM_MACROS-1:0] mask_i,
    input  logic                    [         cmb_pkg::SKIP_W-1:0] skip_i,
    input  logic                    [          cmb_pkg::ROW_W-1:0] addr_lo_i,
    input  logic                    [          cmb_pkg::ROW_W-1:0] addr_hi_i,
    input  logic                    [     cmb_pkg::MAX_PWIDTH-1:0] cmp_mask_i,
    input  logic                    [              NUM_MACROS-1:0] proto_err_i,
    input  logic                                                   tt_sweep_i,
    input  logic                    [    cmb_pkg::MACRO_IDX_W-1:0] tt_target_i,
    input  logic                    [      cmb_pkg::TT_WORD_W-1:0] tt_lo_i,
    input  logic                    [      cmb_pkg::TT_WORD_W-1:0] tt_hi_i,
    input  logic                    [                        15:0] qsc_timeout_i,
    input  logic                    [                        23:0] slice_period_i,
    input  logic                    [                         7:0] ecc_thresh_i,
    // words written in the previous cycle, one bit per program element or macro
    input  logic                    [                        15:0] prog_fresh_i,
    input  cmb_pkg::cmb_elem_t                                     prog_wdata_i,
    input  logic                    [              NUM_MACROS-1:0] repair_fresh_i,
    input  cmb_pkg::cmb_remap_t                                    repair_wdata_i,
    output logic                                                   mapped_o,
    output logic                    [                        31:0] read_word_o
);

  import cmb_pkg::*;
  import cmb_regs_pkg::*;

  localparam int unsigned PROG_DEPTH = (CFG.prog_depth < 16) ? CFG.prog_depth : 16;
  localparam int unsigned NUM_HIST = CFG.num_hist;
  localparam int unsigned NUM_WORDS = NUM_BLOCKS * BLOCK_WORDS;
  localparam logic [31:0] ID_VALUE = 32'h434D_4201;

  // mapped word indices
  function automatic logic [NUM_WORDS-1:0] mapped_words();
    logic [NUM_WORDS-1:0] mapped;
    mapped = '0;
    for (int unsigned i = 32'(IDX_ID); i <= 32'(IDX_FUSE_ERR); i++) mapped[i] = 1'b1;
    for (int unsigned i = 32'(IDX_TT_CTRL); i <= 32'(IDX_TT_STATUS); i++) mapped[i] = 1'b1;
    for (int unsigned i = 32'(IDX_FENCE); i <= 32'(IDX_MCE); i++) mapped[i] = 1'b1;
    for (int unsigned i = 32'(IDX_QSC_TIMEOUT); i <= 32'(IDX_DROPPED); i++) mapped[i] = 1'b1;
    for (int unsigned i = 0; i < PROG_DEPTH; i++) mapped[32'(IDX_PROG0)+i] = 1'b1;
    for (int unsigned i = 0; i < NUM_HIST; i++) mapped[32'(IDX_TT_COUNT0)+i] = 1'b1;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      mapped[32'(IDX_FAIL_CNT0)+m] = 1'b1;
      mapped[32'(IDX_REPAIR0)+m]   = 1'b1;
      mapped[32'(IDX_ANA0)+m]      = 1'b1;
      mapped[32'(IDX_PROPOSAL0)+m] = 1'b1;
      mapped[32'(IDX_ECC_CNT0)+m]  = 1'b1;
      mapped[32'(IDX_ORIGIN0)+m]   = 1'b1;
    end
    return mapped;
  endfunction

  localparam logic [NUM_WORDS-1:0] MAPPED = mapped_words();

  // A word written in the previous cycle is not yet in its unit. It is picked per element and
  // per macro ahead of the index mux, to keep the bypass off the read path.
  cmb_elem_t  [          15:0] prog_view;
  cmb_remap_t [NUM_MACROS-1:0] repair_view;

  always_comb begin
    for (int unsigned i = 0; i < 16; i++) begin
      prog_view[i] = prog_fresh_i[i] ? prog_wdata_i : hw_i.prog[i];
    end
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      repair_view[m] = repair_fresh_i[m] ? repair_wdata_i : hw_i.remap[m];
    end
  end

  // word table, zero where nothing is mapped
  logic [NUM_WORDS-1:0][31:0] words;

  always_comb begin
    for (int unsigned i = 0; i < NUM_WORDS; i++) words[i] = '0;

    // control and results
    words[IDX_ID] = ID_VALUE;
    words[IDX_CTRL][CTRL_LOCK] = lock_i;
    words[IDX_RUN_CFG][2:0] = run_cfg_i;
    words[IDX_STATUS][0] = run_active_i;
    words[IDX_STATUS][1] = post_active_i;
    words[IDX_STATUS][2] = hw_i.mem_ready;
    words[IDX_STATUS][3] = hw_i.run_fail;
    words[IDX_STATUS][4] = hw_i.run_stopped;
    words[IDX_STATUS][5] = hw_i.run_aborted;
    words[IDX_STATUS][6] = hw_i.post_fail;
    words[IDX_STATUS][7] = hw_i.fuse_busy;
    words[IDX_STATUS][8] = hw_i.capture.valid;
    words[IDX_STATUS][9] = hw_i.wait_release;
    words[IDX_EVENT][NUM_EVENTS-1:0] = event_i;
    words[IDX_IRQ_EN][NUM_EVENTS-1:0] = irq_en_i;
    words[IDX_BUDGET][BUDGET_W-1:0] = budget_i;
    words[IDX_MASK][NUM_MACROS-1:0] = mask_i;
    words[IDX_SKIP][SKIP_W-1:0] = skip_i;
    words[IDX_ADDR_LO][ROW_W-1:0] = addr_lo_i;
    words[IDX_ADDR_HI][ROW_W-1:0] = addr_hi_i;
    words[IDX_CMP_MASK0] = cmp_mask_i[31:0];
    words[IDX_CMP_MASK1] = cmp_mask_i[63:32];
    words[IDX_CMP_MASK2][MAX_PWIDTH-65:0] = cmp_mask_i[MAX_PWIDTH-1:64];
    words[IDX_RUN_FAILS][RUN_FAIL_CNT_W-1:0] = hw_i.run_fails;
    words[IDX_CAP_INFO][4:0] = hw_i.capture.macro;
    words[IDX_CAP_INFO][8:5] = hw_i.capture.elem;
    words[IDX_CAP_INFO][10:9] = hw_i.capture.opi;
    words[IDX_CAP_INFO][23:12] = hw_i.capture.addr;
    words[IDX_CAP_INFO][31] = hw_i.capture.valid;
    words[IDX_CAP_EXP0] = hw_i.capture.expected[31:0];
    words[IDX_CAP_EXP1] = hw_i.capture.expected[63:32];
    words[IDX_CAP_EXP2][MAX_PWIDTH-65:0] = hw_i.capture.expected[MAX_PWIDTH-1:64];
    words[IDX_CAP_READ0] = hw_i.capture.read[31:0];
    words[IDX_CAP_READ1] = hw_i.capture.read[63:32];
    words[IDX_CAP_READ2][MAX_PWIDTH-65:0] = hw_i.capture.read[MAX_PWIDTH-1:64];
    words[IDX_MACRO_FAIL][NUM_MACROS-1:0] = hw_i.macro_fail[NUM_MACROS-1:0];
    words[IDX_PROTO_ERR][NUM_MACROS-1:0] = proto_err_i;
    words[IDX_FUSE_ERR][NUM_MACROS-1:0] = hw_i.fuse_err[NUM_MACROS-1:0];

    // transparent test
    words[IDX_TT_CTRL][TT_SWEEP] = tt_sweep_i;
    words[IDX_TT_CTRL][TT_TARGET+:MACRO_IDX_W] = tt_target_i;
    words[IDX_TT_LO][TT_WORD_W-1:0] = tt_lo_i;
    words[IDX_TT_HI][TT_WORD_W-1:0] = tt_hi_i;
    words[IDX_TT_STATUS][0] = hw_i.tt_active;
    words[IDX_TT_STATUS][8:4] = hw_i.tt_macro;
    words[IDX_TT_STATUS][26:16] = hw_i.tt_word;
    for (int unsigned i = 0; i < NUM_HIST; i++) begin
      words[32'(IDX_TT_COUNT0)+i][15:0]  = hw_i.tt_passes[i];
      words[32'(IDX_TT_COUNT0)+i][23:16] = hw_i.tt_skips[i];
      words[32'(IDX_TT_COUNT0)+i][31:24] = hw_i.tt_fails[i];
    end

    // fences and scheduling, FENCE_SET and FENCE_CLR read zero
    words[IDX_FENCE][NUM_STREAMS_MAX-1:0] = hw_i.fence;
    words[IDX_MCE][0] = hw_i.mce;
    words[IDX_QSC_TIMEOUT][15:0] = qsc_timeout_i;
    words[IDX_SLICE_PERIOD][23:0] = slice_period_i;
    words[IDX_ECC_THRESH][7:0] = ecc_thresh_i;
    words[IDX_DROPPED][NUM_MACROS-1:0] = hw_i.dropped[NUM_MACROS-1:0];

    // program and per-macro words
    for (int unsigned i = 0; i < PROG_DEPTH; i++) begin
      words[32'(IDX_PROG0)+i][ELEM_WORD_W-1:0] = prog_view[i];
    end
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      words[32'(IDX_FAIL_CNT0)+m][FAIL_CNT_W-1:0] = hw_i.fail_cnt[m];
      words[32'(IDX_REPAIR0)+m] = repair_view[m];
      words[32'(IDX_ANA0)+m][$bits(cmb_ana_t)-1:0] = hw_i.ana[m];
      words[32'(IDX_PROPOSAL0)+m] = hw_i.proposal[m];
      words[32'(IDX_ECC_CNT0)+m][7:0] = hw_i.ecc_cnt[m];
      words[32'(IDX_ORIGIN0)+m][0] = hw_i.origin[m].row0_field;
      words[32'(IDX_ORIGIN0)+m][1] = hw_i.origin[m].row1_field;
      words[32'(IDX_ORIGIN0)+m][2] = hw_i.origin[m].col_field;
      words[32'(IDX_ORIGIN0)+m][4] = hw_i.origin[m].pending;
      words[32'(IDX_ORIGIN0)+m][5] = hw_i.origin[m].unrepairable;
    end
  end

  // read mux, an and-or of one-hot selects: the word in every block first, then the block
  logic [NUM_BLOCKS-1:0][31:0] block_words;
  logic [NUM_BLOCKS-1:0]       block_mapped;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BLOCKS; b++) begin
      logic [31:0] word;
      logic        hit;
      word = '0;
      hit  = 1'b0;
      for (int unsigned w = 0; w < BLOCK_WORDS; w++) begin
        word = word | ({32{sel_i.word[w]}} & words[b*BLOCK_WORDS+w]);
        hit  = hit | (sel_i.word[w] & MAPPED[b*BLOCK_WORDS+w]);
      end
      block_words[b]  = word;
      block_mapped[b] = hit;
    end
  end

  always_comb begin
    read_word_o = '0;
    for (int unsigned b = 0; b < NUM_BLOCKS; b++) begin
      read_word_o = read_word_o | ({32{sel_i.block[b]}} & block_words[b]);
    end
  end

  assign mapped_o = |(sel_i.block & block_mapped);

endmodule
