module cmb_regs_read #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NUM_MACROS = cmb_pkg::num_macros(CFG)
) (
    input  logic                  [cmb_regs_pkg::INDEX_W-1:0]    index_i,
    // the events and the busy flags of the units are not read here
    // verilator lint_off UNUSEDSIGNAL
    input  cmb_pkg::cmb_regs_in_t                                hw_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                 run_active_i,
    input  logic                                                 post_active_i,
    // register state
    input  logic                                                 lock_i,
    input  logic                  [                         2:0] run_cfg_i,
    input  logic                  [cmb_regs_pkg::NUM_EVENTS-1:0] event_i,
    input  logic                  [cmb_regs_pkg::NUM_EVENTS-1:0] irq_en_i,
    input  logic                  [         cmb_pkg::BUDGET_W-1:0] budget_i,
    input  logic                  [                NUM_MACROS-1:0] mask_i,
    input  logic                  [           cmb_pkg::SKIP_W-1:0] skip_i,
    input  logic                  [            cmb_pkg::ROW_W-1:0] addr_lo_i,
    input  logic                  [            cmb_pkg::ROW_W-1:0] addr_hi_i,
    input  logic                  [       cmb_pkg::MAX_PWIDTH-1:0] cmp_mask_i,
    input  logic                  [                NUM_MACROS-1:0] proto_err_i,
    input  logic                                                 tt_sweep_i,
    input  logic                  [      cmb_pkg::MACRO_IDX_W-1:0] tt_target_i,
    input  logic                  [        cmb_pkg::TT_WORD_W-1:0] tt_lo_i,
    input  logic                  [        cmb_pkg::TT_WORD_W-1:0] tt_hi_i,
    input  logic                  [                          15:0] qsc_timeout_i,
    input  logic                  [                          23:0] slice_period_i,
    input  logic                  [                           7:0] ecc_thresh_i,
    // words written in the previous cycle, one bit per program element or macro
    input  logic                  [                          15:0] prog_fresh_i,
    input  cmb_pkg::cmb_elem_t                                   prog_wdata_i,
    input  logic                  [                NUM_MACROS-1:0] repair_fresh_i,
    input  cmb_pkg::cmb_remap_t                                  repair_wdata_i,
    output logic                                                 mapped_o,
    output logic                  [                          31:0] read_word_o
);

  import cmb_pkg::*;
  import cmb_regs_pkg::*;

  localparam int unsigned PROG_DEPTH = (CFG.prog_depth < 16) ? CFG.prog_depth : 16;
  localparam int unsigned NUM_HIST = CFG.num_hist;
  localparam logic [31:0] ID_VALUE = 32'h434D_4201;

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

  // read mux
  logic [3:0] prog_index;
  logic [4:0] macro_index;

  assign prog_index  = index_i[3:0];
  assign macro_index = index_i[4:0];

  always_comb begin
    mapped_o    = 1'b1;
    read_word_o = '0;

    unique case (index_i)
      IDX_ID: read_word_o = ID_VALUE;
      IDX_CTRL: read_word_o[CTRL_LOCK] = lock_i;
      IDX_RUN_CFG: read_word_o[2:0] = run_cfg_i;
      IDX_STATUS: begin
        read_word_o[0] = run_active_i;
        read_word_o[1] = post_active_i;
        read_word_o[2] = hw_i.mem_ready;
        read_word_o[3] = hw_i.run_fail;
        read_word_o[4] = hw_i.run_stopped;
        read_word_o[5] = hw_i.run_aborted;
        read_word_o[6] = hw_i.post_fail;
        read_word_o[7] = hw_i.fuse_busy;
        read_word_o[8] = hw_i.capture.valid;
        read_word_o[9] = hw_i.wait_release;
      end
      IDX_EVENT: read_word_o[NUM_EVENTS-1:0] = event_i;
      IDX_IRQ_EN: read_word_o[NUM_EVENTS-1:0] = irq_en_i;
      IDX_FENCE: read_word_o[NUM_STREAMS_MAX-1:0] = hw_i.fence;
      IDX_FENCE_SET: ;
      IDX_FENCE_CLR: ;
      IDX_MCE: read_word_o[0] = hw_i.mce;
      IDX_QSC_TIMEOUT: read_word_o[15:0] = qsc_timeout_i;
      IDX_SLICE_PERIOD: read_word_o[23:0] = slice_period_i;
      IDX_ECC_THRESH: read_word_o[7:0] = ecc_thresh_i;
      IDX_DROPPED: read_word_o[NUM_MACROS-1:0] = hw_i.dropped[NUM_MACROS-1:0];
      IDX_BUDGET: read_word_o[BUDGET_W-1:0] = budget_i;
      IDX_MASK: read_word_o[NUM_MACROS-1:0] = mask_i;
      IDX_SKIP: read_word_o[SKIP_W-1:0] = skip_i;
      IDX_ADDR_LO: read_word_o[ROW_W-1:0] = addr_lo_i;
      IDX_ADDR_HI: read_word_o[ROW_W-1:0] = addr_hi_i;
      IDX_CMP_MASK0: read_word_o = cmp_mask_i[31:0];
      IDX_CMP_MASK1: read_word_o = cmp_mask_i[63:32];
      IDX_CMP_MASK2: read_word_o[MAX_PWIDTH-65:0] = cmp_mask_i[MAX_PWIDTH-1:64];
      IDX_RUN_FAILS: read_word_o[RUN_FAIL_CNT_W-1:0] = hw_i.run_fails;
      IDX_CAP_INFO: begin
        read_word_o[4:0]   = hw_i.capture.macro;
        read_word_o[8:5]   = hw_i.capture.elem;
        read_word_o[10:9]  = hw_i.capture.opi;
        read_word_o[23:12] = hw_i.capture.addr;
        read_word_o[31]    = hw_i.capture.valid;
      end
      IDX_CAP_EXP0: read_word_o = hw_i.capture.expected[31:0];
      IDX_CAP_EXP1: read_word_o = hw_i.capture.expected[63:32];
      IDX_CAP_EXP2: read_word_o[MAX_PWIDTH-65:0] = hw_i.capture.expected[MAX_PWIDTH-1:64];
      IDX_CAP_READ0: read_word_o = hw_i.capture.read[31:0];
      IDX_CAP_READ1: read_word_o = hw_i.capture.read[63:32];
      IDX_CAP_READ2: read_word_o[MAX_PWIDTH-65:0] = hw_i.capture.read[MAX_PWIDTH-1:64];
      IDX_MACRO_FAIL: read_word_o[NUM_MACROS-1:0] = hw_i.macro_fail[NUM_MACROS-1:0];
      IDX_PROTO_ERR: read_word_o[NUM_MACROS-1:0] = proto_err_i;
      IDX_FUSE_ERR: read_word_o[NUM_MACROS-1:0] = hw_i.fuse_err[NUM_MACROS-1:0];
      IDX_TT_CTRL: begin
        read_word_o[TT_SWEEP]              = tt_sweep_i;
        read_word_o[TT_TARGET+:MACRO_IDX_W] = tt_target_i;
      end
      IDX_TT_LO: read_word_o[TT_WORD_W-1:0] = tt_lo_i;
      IDX_TT_HI: read_word_o[TT_WORD_W-1:0] = tt_hi_i;
      IDX_TT_STATUS: begin
        read_word_o[0]     = hw_i.tt_active;
        read_word_o[8:4]   = hw_i.tt_macro;
        read_word_o[26:16] = hw_i.tt_word;
      end
      default: begin
        if (index_i[INDEX_W-1:4] == IDX_PROG0[INDEX_W-1:4] && 32'(prog_index) < PROG_DEPTH) begin
          read_word_o[ELEM_WORD_W-1:0] = prog_view[prog_index];
        end else if (index_i[INDEX_W-1:5] == IDX_FAIL_CNT0[INDEX_W-1:5] &&
                     32'(macro_index) < NUM_MACROS) begin
          read_word_o[FAIL_CNT_W-1:0] = hw_i.fail_cnt[macro_index];
        end else if (index_i[INDEX_W-1:5] == IDX_REPAIR0[INDEX_W-1:5] &&
                     32'(macro_index) < NUM_MACROS) begin
          read_word_o = repair_view[macro_index];
        end else if (index_i[INDEX_W-1:5] == IDX_ANA0[INDEX_W-1:5] &&
                     32'(macro_index) < NUM_MACROS) begin
          read_word_o[$bits(cmb_ana_t)-1:0] = hw_i.ana[macro_index];
        end else if (index_i[INDEX_W-1:5] == IDX_PROPOSAL0[INDEX_W-1:5] &&
                     32'(macro_index) < NUM_MACROS) begin
          read_word_o = hw_i.proposal[macro_index];
        end else if (index_i[INDEX_W-1:5] == IDX_ECC_CNT0[INDEX_W-1:5] &&
                     32'(macro_index) < NUM_MACROS) begin
          read_word_o[7:0] = hw_i.ecc_cnt[macro_index];
        end else if (index_i[INDEX_W-1:5] == IDX_ORIGIN0[INDEX_W-1:5] &&
                     32'(macro_index) < NUM_MACROS) begin
          read_word_o[0] = hw_i.origin[macro_index].row0_field;
          read_word_o[1] = hw_i.origin[macro_index].row1_field;
          read_word_o[2] = hw_i.origin[macro_index].col_field;
          read_word_o[4] = hw_i.origin[macro_index].pending;
          read_word_o[5] = hw_i.origin[macro_index].unrepairable;
        end else if (index_i[INDEX_W-1:4] == IDX_TT_COUNT0[INDEX_W-1:4] &&
                     32'(prog_index) < NUM_HIST) begin
          read_word_o[15:0]  = hw_i.tt_passes[prog_index];
          read_word_o[23:16] = hw_i.tt_skips[prog_index];
          read_word_o[31:24] = hw_i.tt_fails[prog_index];
        end else begin
          mapped_o = 1'b0;
        end
      end
    endcase
  end

endmodule
