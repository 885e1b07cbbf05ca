// The cover points are bound into tb_top and reach the design through tb_top.dut, so the
// names below follow the top's interconnect and only a few unit internals.
module cmb_cover
  import cmb_pkg::*;
#(
    parameter cmb_cfg_t CFG = CMB_CFG_DEFAULT
);

  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned NUM_STREAMS = num_streams(CFG);
  localparam int unsigned DEEPEST = max_depth(CFG);
  localparam int unsigned NUM_FAULT_TYPES = 4;

  // register indices, as byte offset / 4
  localparam int unsigned REG_CTRL = 'h001;
  localparam int unsigned REG_RUN_CFG = 'h002;
  localparam int unsigned REG_BUDGET = 'h006;
  localparam int unsigned REG_MASK = 'h007;
  localparam int unsigned REG_CMP_MASK2 = 'h00D;
  localparam int unsigned REG_SKIP = 'h008;
  localparam int unsigned REG_PROG0 = 'h020;
  localparam int unsigned REG_REPAIR0 = 'h060;
  localparam int unsigned REG_TT_LO = 'h0C1;
  localparam int unsigned REG_TT_HI = 'h0C2;

  typedef enum int {
    RULE_UNMAPPED,
    RULE_READ_ONLY,
    RULE_STROBE,
    RULE_START,
    RULE_RUN_ACTIVE,
    RULE_PROG,
    RULE_MASK,
    RULE_BUDGET,
    RULE_REPAIR,
    RULE_TT_RANGE
  } rule_e;

  // ieee 1149.1 controller states
  typedef enum logic [3:0] {
    TAP_RESET,
    TAP_IDLE,
    TAP_SELECT_DR,
    TAP_CAPTURE_DR,
    TAP_SHIFT_DR,
    TAP_EXIT1_DR,
    TAP_PAUSE_DR,
    TAP_EXIT2_DR,
    TAP_UPDATE_DR,
    TAP_SELECT_IR,
    TAP_CAPTURE_IR,
    TAP_SHIFT_IR,
    TAP_EXIT1_IR,
    TAP_PAUSE_IR,
    TAP_EXIT2_IR,
    TAP_UPDATE_IR
  } tap_state_e;

  logic clk;
  logic rst_n;
  logic tck;
  logic trst_n;

  assign clk    = tb_top.clk;
  assign rst_n  = tb_top.rst_n;
  assign tck    = tb_top.tck;
  assign trst_n = tb_top.trst_n;

  function automatic int unsigned kind_of(int unsigned macro);
    if (macro < CFG.num_hist) return 0;
    if (macro < CFG.num_hist + CFG.num_hash) return 1;
    return 2;
  endfunction

  function automatic int unsigned stream_of(int unsigned macro);
    return (macro < NH) ? macro / 2 : NUM_STREAMS;
  endfunction

  function automatic logic read_only(int unsigned index);
    return index == 'h000 || index == 'h003 || index == 'h0C3 || index == 'h0E0 ||
        index == 'h0EB || (index >= 'h00E && index <= 'h018 && index != 'h017) ||
        (index >= 'h040 && index < 'h060) || (index >= 'h080 && index < 'h0C0) ||
        (index >= 'h0D0 && index < 'h0E0) || (index >= 'h100 && index < 'h140);
  endfunction

  // a refused read can only be unmapped
  function automatic rule_e rule_of(int unsigned index, logic write, logic [3:0] strobe);
    if (!write) return RULE_UNMAPPED;
    if (read_only(index)) return RULE_READ_ONLY;
    if (strobe != 4'hF) return RULE_STROBE;
    if (index == REG_CTRL) return RULE_START;
    if (index == REG_RUN_CFG || (index >= REG_SKIP && index <= REG_CMP_MASK2)) begin
      return RULE_RUN_ACTIVE;
    end
    if (index >= REG_PROG0 && index < REG_PROG0 + 16) return RULE_PROG;
    if (index == REG_MASK) return RULE_MASK;
    if (index == REG_BUDGET) return RULE_BUDGET;
    if (index >= REG_REPAIR0 && index < REG_REPAIR0 + 32) return RULE_REPAIR;
    if (index == REG_TT_LO || index == REG_TT_HI) return RULE_TT_RANGE;
    return RULE_UNMAPPED;
  endfunction

  // faults the testbench placed in each macro model
  logic [NM-1:0][NUM_FAULT_TYPES-1:0] fault_types = '0;
  logic [NM-1:0] spare_col_fault = '0;
  logic [NM-1:0] spare_row_forced = '0;

  always @(tb_top.macro_event) begin
    automatic int unsigned macro = tb_top.macro_sel;
    automatic string op = tb_top.macro_op.name();
    if (macro < NM) begin
      case (op)
        "OP_STUCK": begin
          fault_types[macro][0] = 1'b1;
          if (int'(tb_top.arg[2]) == macro_width(CFG, macro)) spare_col_fault[macro] = 1'b1;
        end
        "OP_TRANSITION": begin
          fault_types[macro][1] = 1'b1;
          if (int'(tb_top.arg[2]) == macro_width(CFG, macro)) spare_col_fault[macro] = 1'b1;
        end
        "OP_COUPLING": fault_types[macro][2] = 1'b1;
        "OP_ALIAS": fault_types[macro][3] = 1'b1;
        "OP_CLEAR": begin
          fault_types[macro] = '0;
          spare_col_fault[macro] = 1'b0;
        end
        "OP_FORCE0", "OP_FORCE1": spare_row_forced[macro] = 1'b1;
        default: ;
      endcase
    end
  end

  // run context
  logic run_phys = 1'b0;
  logic run_sof = 1'b0;
  logic run_software = 1'b0;
  logic [SKIP_W-1:0] run_skip = '0;
  logic [NM-1:0] run_mask = '0;
  logic [NM-1:0] run_failed = '0;
  logic [NM-1:0] rec_fail;
  logic [NM-1:0] tt_failed = '0;
  logic [$clog2(NM)-1:0] lowest_fail = '0;
  logic lowest_armed = 1'b0;
  int unsigned post_waves = 0;
  int unsigned since_fail_done = 1000;
  int unsigned since_capture = 1000;

  always_comb begin
    for (int m = 0; m < NM; m++) rec_fail[m] = tb_top.dut.rec[m].valid && tb_top.dut.rec[m].fail;
  end

  always @(posedge clk) begin
    if (tb_top.dut.march_start) begin
      run_phys     <= tb_top.dut.march_run.phys;
      run_sof      <= tb_top.dut.march_run.stop_on_fail;
      run_software <= tb_top.dut.march_run.software;
      run_skip     <= tb_top.dut.march_run.skip;
      run_mask     <= tb_top.dut.march_run.mask[NM-1:0];
      run_failed   <= '0;
    end else begin
      run_failed <= run_failed | rec_fail;
    end

    if (!tb_top.dut.capture.valid && $countones(rec_fail) >= 2 && !lowest_armed) begin
      lowest_armed <= 1'b1;
      for (int m = NM - 1; m >= 0; m--) if (rec_fail[m]) lowest_fail <= m[$bits(lowest_fail)-1:0];
    end else if (tb_top.dut.march_start) begin
      lowest_armed <= 1'b0;
    end

    if (!tb_top.dut.post_busy) post_waves <= 0;
    else if (tb_top.dut.march_start) post_waves <= post_waves + 1;

    if (tb_top.dut.march_done && tb_top.dut.march_fail) since_fail_done <= 0;
    else if (since_fail_done < 1000) since_fail_done <= since_fail_done + 1;
  end

  // 1, 2: fault types and spares, per macro kind
  for (genvar m = 0; m < NM; m++) begin : g_macro
    localparam int unsigned KIND = kind_of(m);
    localparam int unsigned DEPTH = macro_depth(CFG, m);
    localparam int unsigned WIDTH = macro_width(CFG, m);
    logic fail_now;
    logic done_clean;

    assign fail_now = rec_fail[m];
    assign done_clean = tb_top.dut.march_done && run_mask[m] && !run_phys && !run_failed[m] &&
        !rec_fail[m] && |fault_types[m];

    if (KIND == 0) begin : g_hist
      c01_hist_stuck_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][0]);
      c01_hist_stuck_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][0]);
      c01_hist_transition_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][1]);
      c01_hist_transition_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][1]);
      c01_hist_coupling_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][2]);
      c01_hist_coupling_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][2]);
      c01_hist_address_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][3]);
      c01_hist_address_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][3]);
      c02_hist_spare_column :
      cover property (@(posedge clk) fail_now && tb_top.dut.rec[m].col == WIDTH);
    end else if (KIND == 1) begin : g_hash
      c01_hash_stuck_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][0]);
      c01_hash_stuck_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][0]);
      c01_hash_transition_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][1]);
      c01_hash_transition_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][1]);
      c01_hash_coupling_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][2]);
      c01_hash_coupling_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][2]);
      c01_hash_address_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][3]);
      c01_hash_address_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][3]);
      c02_hash_spare_column :
      cover property (@(posedge clk) fail_now && tb_top.dut.rec[m].col == WIDTH);
    end else begin : g_huff
      c01_huff_stuck_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][0]);
      c01_huff_stuck_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][0]);
      c01_huff_transition_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][1]);
      c01_huff_transition_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][1]);
      c01_huff_coupling_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][2]);
      c01_huff_coupling_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][2]);
      c01_huff_address_logical :
      cover property (@(posedge clk) fail_now && !run_phys && fault_types[m][3]);
      c01_huff_address_physical :
      cover property (@(posedge clk) fail_now && run_phys && fault_types[m][3]);
      c02_huff_spare_column :
      cover property (@(posedge clk) fail_now && tb_top.dut.rec[m].col == WIDTH);
    end

    c02_spare_row0_fail :
    cover property (@(posedge clk) fail_now && run_phys && tb_top.dut.rec[m].row == DEPTH);
    c02_spare_row1_fail :
    cover property (@(posedge clk) fail_now && run_phys && tb_top.dut.rec[m].row == DEPTH + 1);
    c02_hidden_by_row_remap :
    cover property (@(posedge clk) done_clean &&
                    (tb_top.dut.remap[m].row0_valid || tb_top.dut.remap[m].row1_valid));
    c02_hidden_by_column_entry :
    cover property (@(posedge clk) done_clean && tb_top.dut.remap[m].col_valid);

    // 17: the spare column test of the repair flow, an automatic physical run
    c17_spare_column_defect_found :
    cover property (@(posedge clk) fail_now && run_phys && !run_software &&
                    tb_top.dut.rec[m].col == WIDTH && 32'(tb_top.dut.rec[m].row) < DEPTH);

    // 14: verdicts
    c14_clean :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_CLEAN &&
                    !tb_top.dut.ana[m].overflow);
    c14_clean_overflow :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_CLEAN &&
                    tb_top.dut.ana[m].overflow);
    c14_repair :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_REPAIR &&
                    !tb_top.dut.ana[m].overflow);
    c14_repair_overflow :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_REPAIR &&
                    tb_top.dut.ana[m].overflow);
    c14_unrepairable :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_UNREPAIRABLE &&
                    !tb_top.dut.ana[m].overflow);
    c14_unrepairable_overflow :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_UNREPAIRABLE &&
                    tb_top.dut.ana[m].overflow);
    c14_moved_spare_row :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_REPAIR &&
                    ((tb_top.dut.remap[m].row0_valid && tb_top.dut.proposal[m].row0_valid &&
                      tb_top.dut.remap[m].row0 != tb_top.dut.proposal[m].row0) ||
                     (tb_top.dut.remap[m].row1_valid && tb_top.dut.proposal[m].row1_valid &&
                      tb_top.dut.remap[m].row1 != tb_top.dut.proposal[m].row1)));
    c14_new_column_entry :
    cover property (@(posedge clk) tb_top.dut.ana[m].verdict == VERDICT_REPAIR &&
                    tb_top.dut.proposal[m].col_valid && !tb_top.dut.remap[m].col_valid);
    c14_kept_by_stop_on_fail :
    cover property (@(posedge clk) tb_top.dut.march_done && run_sof && run_mask[m] &&
                    tb_top.dut.ana[m].verdict != VERDICT_NONE);
    c14_kept_by_physical :
    cover property (@(posedge clk) tb_top.dut.march_done && run_phys && run_mask[m] &&
                    tb_top.dut.ana[m].verdict != VERDICT_NONE);
    c14_cleared_by_abort :
    cover property (@(posedge clk) $past(tb_top.dut.ana[m].verdict) != VERDICT_NONE &&
                    tb_top.dut.ana[m].verdict == VERDICT_NONE && rst_n && $past(rst_n) &&
                    !tb_top.dut.tt_active);

    // 15: fences by macro kind
    if (KIND == 0) begin : g_hist_fence
      c15_fence_from_hist :
      cover property (@(posedge clk) tb_top.dut.fence_evt &&
                      $past(tb_top.dut.ana[m].verdict) == VERDICT_UNREPAIRABLE);
      c15_verdict_on_fenced_stream :
      cover property (@(posedge clk)
                      $past(tb_top.dut.ana[m].verdict) != VERDICT_UNREPAIRABLE &&
                      tb_top.dut.ana[m].verdict == VERDICT_UNREPAIRABLE &&
                      tb_top.dut.fence[stream_of(m)]);
    end else if (KIND == 1) begin : g_hash_fence
      c15_fence_from_hash :
      cover property (@(posedge clk) tb_top.dut.fence_evt &&
                      $past(tb_top.dut.ana[m].verdict) == VERDICT_UNREPAIRABLE);
    end else begin : g_huff_fence
      c15_fence_from_huff :
      cover property (@(posedge clk) tb_top.dut.fence_evt &&
                      $past(tb_top.dut.ana[m].verdict) == VERDICT_UNREPAIRABLE);
    end
  end

  // 3: capture and stop-on-fail
  logic capture_prev = 1'b0;
  logic capture_rise;
  always @(posedge clk) capture_prev <= tb_top.dut.capture.valid;
  assign capture_rise = tb_top.dut.capture.valid && !capture_prev;

  c03_first_fail_captured :
  cover property (@(posedge clk) capture_rise && run_skip == 0);
  c03_fail_2_captured :
  cover property (@(posedge clk) capture_rise && run_skip == 1);
  c03_fail_3_captured :
  cover property (@(posedge clk) capture_rise && run_skip == 2);
  c03_later_fail_captured :
  cover property (@(posedge clk) capture_rise && run_skip >= 3);
  c03_last_fail_captured :
  cover property (@(posedge clk) tb_top.dut.march_done && tb_top.dut.capture.valid &&
                  run_skip != 0 &&
                  tb_top.dut.run_fails == run_skip + 1);
  c03_skip_past_fail_count :
  cover property (@(posedge clk) tb_top.dut.march_done && tb_top.dut.march_fail &&
                  !tb_top.dut.capture.valid);
  c03_stop_on_fail_completes :
  cover property (@(posedge clk) tb_top.dut.march_done && run_sof && !tb_top.dut.march_fail);
  c03_stop_on_fail_stops :
  cover property (@(posedge clk) tb_top.dut.march_done && run_sof && tb_top.dut.march_stopped);

  // 4: two macros on one op
  c04_two_macros_one_op :
  cover property (@(posedge clk) $countones(rec_fail) >= 2);
  c04_lowest_macro_captured :
  cover property (@(posedge clk) capture_rise && lowest_armed &&
                  tb_top.dut.capture.macro == MACRO_IDX_W'(lowest_fail));

  // 5: backgrounds, orders, ranges and masks
  // the lowest macro with a valid op stands for the run
  logic first_valid;
  cmb_op_t first_op;
  logic first_valid_prev = 1'b0;
  cmb_op_t first_op_prev = '0;

  always_comb begin
    first_valid = 1'b0;
    first_op = '0;
    for (int m = NM - 1; m >= 0; m--) begin
      if (tb_top.dut.op[m].valid) begin
        first_valid = 1'b1;
        first_op = tb_top.dut.op[m];
      end
    end
  end

  always @(posedge clk) begin
    first_valid_prev <= first_valid;
    first_op_prev <= first_op;
  end

  c05_bg_solid :
  cover property (@(posedge clk) first_valid && first_op.bg == BG_SOLID);
  c05_bg_checker :
  cover property (@(posedge clk) first_valid && first_op.bg == BG_CHECKER);
  c05_bg_row :
  cover property (@(posedge clk) first_valid && first_op.bg == BG_ROW);
  c05_bg_column :
  cover property (@(posedge clk) first_valid && first_op.bg == BG_COL);
  c05_order_up :
  cover property (@(posedge clk) first_valid && first_valid_prev &&
                  first_op.elem == first_op_prev.elem && first_op.addr == first_op_prev.addr + 1);
  c05_order_down :
  cover property (@(posedge clk) first_valid && first_valid_prev &&
                  first_op.elem == first_op_prev.elem && first_op.addr + 1 == first_op_prev.addr);
  c05_single_row :
  cover property (@(posedge clk) tb_top.dut.march_start &&
                  tb_top.dut.march_run.addr_lo == tb_top.dut.march_run.addr_hi);
  c05_range_past_deepest :
  cover property (@(posedge clk) tb_top.dut.march_start &&
                  32'(tb_top.dut.march_run.addr_hi) >= DEEPEST);
  c05_cmp_mask_logical :
  cover property (@(posedge clk) tb_top.dut.march_start && !tb_top.dut.march_run.phys &&
                  !(&tb_top.dut.march_cmp_mask));
  c05_cmp_mask_physical :
  cover property (@(posedge clk) tb_top.dut.march_start && tb_top.dut.march_run.phys &&
                  !(&tb_top.dut.march_cmp_mask));

  // 6: refusals on both access paths
  logic apb_done;
  logic apb_refused;
  rule_e apb_rule;
  logic tap_done;
  logic tap_refused;
  rule_e tap_rule;

  assign apb_done = tb_top.psel && tb_top.penable && tb_top.pready;
  assign apb_refused = apb_done && tb_top.pslverr;
  assign apb_rule = rule_of(tb_top.paddr[11:2], tb_top.pwrite, tb_top.pstrb);
  assign tap_done = tb_top.dut.tap_ack;
  assign tap_refused = tap_done && tb_top.dut.tap_rsp.err;
  assign tap_rule = rule_of(tb_top.dut.tap_req.addr[11:2], tb_top.dut.tap_req.write, 4'hF);

  c06_apb_unmapped :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_UNMAPPED);
  c06_apb_read_only :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_READ_ONLY);
  c06_apb_strobe :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_STROBE);
  c06_apb_start :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_START);
  c06_apb_run_active :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_RUN_ACTIVE);
  c06_apb_prog :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_PROG);
  c06_apb_mask :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_MASK);
  c06_apb_budget :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_BUDGET);
  c06_apb_repair :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_REPAIR);
  c06_apb_tt_range :
  cover property (@(posedge clk) apb_refused && apb_rule == RULE_TT_RANGE);
  c06_tap_unmapped :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_UNMAPPED);
  c06_tap_read_only :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_READ_ONLY);
  c06_tap_start :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_START);
  c06_tap_run_active :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_RUN_ACTIVE);
  c06_tap_prog :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_PROG);
  c06_tap_mask :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_MASK);
  c06_tap_budget :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_BUDGET);
  c06_tap_repair :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_REPAIR);
  c06_tap_tt_range :
  cover property (@(posedge clk) tap_refused && tap_rule == RULE_TT_RANGE);

  // 7: fuse words
  cmb_remap_t fuse_word;
  logic fuse_take;
  int unsigned fuse_depth;
  int unsigned fuse_width;

  assign fuse_word = cmb_remap_t'(tb_top.fuse_data);
  assign fuse_take = tb_top.fuse_req && tb_top.fuse_ack;
  assign fuse_depth = macro_depth(CFG, tb_top.fuse_addr);
  assign fuse_width = macro_width(CFG, tb_top.fuse_addr);

  c07_fuse_entries_kept :
  cover property (@(posedge clk) fuse_take && !tb_top.fuse_err && fuse_word.row0_valid &&
                  fuse_word.row1_valid && fuse_word.col_valid &&
                  32'(fuse_word.row0) < fuse_depth && 32'(fuse_word.row1) < fuse_depth &&
                  32'(fuse_word.col) <= fuse_width);
  c07_fuse_row0_out_of_range :
  cover property (@(posedge clk) fuse_take && fuse_word.row0_valid &&
                  32'(fuse_word.row0) >= fuse_depth);
  c07_fuse_row1_out_of_range :
  cover property (@(posedge clk) fuse_take && fuse_word.row1_valid &&
                  32'(fuse_word.row1) >= fuse_depth);
  c07_fuse_rows_equal :
  cover property (@(posedge clk) fuse_take && fuse_word.row0_valid && fuse_word.row1_valid &&
                  fuse_word.row0 == fuse_word.row1);
  c07_fuse_column_out_of_range :
  cover property (@(posedge clk) fuse_take && fuse_word.col_valid &&
                  32'(fuse_word.col) > fuse_width);
  c07_fuse_read_error :
  cover property (@(posedge clk) fuse_take && tb_top.fuse_err);

  // 8: post
  c08_post_budget_8 :
  cover property (@(posedge clk) tb_top.dut.march_start && tb_top.dut.post_busy &&
                  tb_top.post_budget == 4'd8);
  c08_post_eight_waves :
  cover property (@(posedge clk) tb_top.dut.post_done_evt && post_waves >= 8);
  c08_post_fails :
  cover property (@(posedge clk) tb_top.dut.post_done_evt && tb_top.dut.post_fail);
  c08_post_disabled :
  cover property (@(posedge clk) tb_top.dut.wait_release && !tb_top.post_en);

  // 9: resets
  logic rst_prev = 1'b0;
  logic trst_prev = 1'b0;
  logic rst_fell;
  logic trst_fell;
  always @(posedge clk) begin
    rst_prev  <= rst_n;
    trst_prev <= trst_n;
  end
  assign rst_fell = !rst_n && rst_prev;
  assign trst_fell = !trst_n && trst_prev;

  c09_reset_in_fuse_load :
  cover property (@(posedge clk) rst_fell && $past(tb_top.dut.fuse_busy));
  c09_reset_in_post :
  cover property (@(posedge clk) rst_fell && $past(tb_top.dut.post_busy) &&
                  !$past(tb_top.dut.fuse_busy));
  c09_reset_in_run :
  cover property (@(posedge clk) rst_fell && $past(tb_top.dut.sw_busy));
  c09_reset_under_traffic :
  cover property (@(posedge clk) rst_fell && $past(|tb_top.traffic_on));
  c09_trst_in_run :
  cover property (@(posedge clk) trst_fell && $past(tb_top.dut.sw_busy));
  c09_trst_in_post :
  cover property (@(posedge clk) trst_fell && $past(tb_top.dut.post_busy));

  // 10: tap timing
  tap_state_e tap_state = TAP_RESET;
  int unsigned since_update = 1000;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state <= TAP_RESET;
      since_update <= 1000;
    end else begin
      unique case (tap_state)
        TAP_RESET: tap_state <= tb_top.tms ? TAP_RESET : TAP_IDLE;
        TAP_IDLE: tap_state <= tb_top.tms ? TAP_SELECT_DR : TAP_IDLE;
        TAP_SELECT_DR: tap_state <= tb_top.tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
        TAP_CAPTURE_DR: tap_state <= tb_top.tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
        TAP_SHIFT_DR: tap_state <= tb_top.tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
        TAP_EXIT1_DR: tap_state <= tb_top.tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
        TAP_PAUSE_DR: tap_state <= tb_top.tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
        TAP_EXIT2_DR: tap_state <= tb_top.tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
        TAP_UPDATE_DR: tap_state <= tb_top.tms ? TAP_SELECT_DR : TAP_IDLE;
        TAP_SELECT_IR: tap_state <= tb_top.tms ? TAP_RESET : TAP_CAPTURE_IR;
        TAP_CAPTURE_IR: tap_state <= tb_top.tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
        TAP_SHIFT_IR: tap_state <= tb_top.tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
        TAP_EXIT1_IR: tap_state <= tb_top.tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
        TAP_PAUSE_IR: tap_state <= tb_top.tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
        TAP_EXIT2_IR: tap_state <= tb_top.tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
        TAP_UPDATE_IR: tap_state <= tb_top.tms ? TAP_SELECT_DR : TAP_IDLE;
        default: tap_state <= TAP_RESET;
      endcase
      if (tap_state == TAP_UPDATE_DR) since_update <= 0;
      else if (since_update < 1000) since_update <= since_update + 1;
    end
  end

  logic capture_dr_seen;
  logic capture_dr_prev = 1'b0;
  always @(posedge clk) begin
    capture_dr_prev <= tap_state == TAP_CAPTURE_DR;
    if (tap_state == TAP_CAPTURE_DR && !capture_dr_prev) since_capture <= 0;
    else if (since_capture < 1000) since_capture <= since_capture + 1;
  end
  assign capture_dr_seen = tap_state == TAP_CAPTURE_DR && !capture_dr_prev;

  c10_trst_before_update :
  cover property (@(posedge clk) trst_fell && $past(tap_state inside {TAP_SHIFT_DR,
                  TAP_EXIT1_DR, TAP_PAUSE_DR, TAP_EXIT2_DR}));
  c10_trst_after_update :
  cover property (@(posedge clk) trst_fell && $past(since_update) < 4);
  c10_capture_before_fail_done :
  cover property (@(posedge clk) tb_top.dut.march_done && tb_top.dut.march_fail &&
                  since_capture < 16);
  c10_capture_at_fail_done :
  cover property (@(posedge clk) capture_dr_seen && since_fail_done < 4);
  c10_capture_after_fail_done :
  cover property (@(posedge clk) capture_dr_seen && since_fail_done >= 4 &&
                  since_fail_done < 64);

  // 11, 12: transparent words and fails
  for (genvar h = 0; h < NH; h++) begin : g_tt
    logic [2:0] word_state;
    logic word_abort;
    logic tt_fail_now;
    logic pass_clean;

    // cmb_tt_word state encoding: idle, r1, capture, w1, r2, w2
    assign word_state = 3'(tb_top.dut.g_hist[h].u_collar.u_core.g_tt.u_tt.state_q);
    assign word_abort = tb_top.dut.g_hist[h].u_collar.u_core.g_tt.u_tt.abort_q;
    assign tt_fail_now = tb_top.dut.tt_fail[h];

    always @(posedge clk) begin
      if (tb_top.dut.tt_pass_start && tb_top.dut.tt_macro == h) tt_failed[h] <= 1'b0;
      else if (tt_fail_now) tt_failed[h] <= 1'b1;
    end
    assign pass_clean = tb_top.dut.tt_pass_evt && tb_top.dut.tt_macro == h && !tt_failed[h] &&
        !tt_fail_now;

    c11_word_aborted :
    cover property (@(posedge clk) word_abort && !$past(word_abort));
    c11_word_skipped :
    cover property (@(posedge clk) tb_top.dut.tt_skip[h]);
    c11_stop_before_w1 :
    cover property (@(posedge clk) tb_top.dut.tt_stop[h] && word_state inside {3'd1, 3'd2});
    c11_stop_after_w1 :
    cover property (@(posedge clk) tb_top.dut.tt_stop[h] && word_state inside {3'd4, 3'd5});
    c11_march_between_w1_w2 :
    cover property (@(posedge clk) tb_top.dut.march_start && word_state inside {3'd4, 3'd5});

    c12_tt_stuck :
    cover property (@(posedge clk) tt_fail_now && fault_types[h][0]);
    c12_tt_transition :
    cover property (@(posedge clk) tt_fail_now && fault_types[h][1]);
    c12_tt_coupling :
    cover property (@(posedge clk) tt_fail_now && fault_types[h][2]);
    c12_tt_address :
    cover property (@(posedge clk) tt_fail_now && fault_types[h][3]);
    c12_tt_spare_row_behind_remap :
    cover property (@(posedge clk) tt_fail_now && spare_row_forced[h] &&
                    ((tb_top.dut.remap[h].row0_valid &&
                      tb_top.dut.tt_rec[h].row == ROW_W'(tb_top.dut.remap[h].row0)) ||
                     (tb_top.dut.remap[h].row1_valid &&
                      tb_top.dut.tt_rec[h].row == ROW_W'(tb_top.dut.remap[h].row1))));
    c12_tt_no_fail_from_spare_column :
    cover property (@(posedge clk) pass_clean && spare_col_fault[h] &&
                    !tb_top.dut.remap[h].col_valid);

    // 13: transparent verdicts
    c13_tt_repairable :
    cover property (@(posedge clk) !tb_top.dut.march_busy && tb_top.dut.mem_ready &&
                    $past(tb_top.dut.ana[h].verdict) != VERDICT_REPAIR &&
                    tb_top.dut.ana[h].verdict == VERDICT_REPAIR);
    c13_tt_unrepairable :
    cover property (@(posedge clk) !tb_top.dut.march_busy && tb_top.dut.mem_ready &&
                    $past(tb_top.dut.ana[h].verdict) != VERDICT_UNREPAIRABLE &&
                    tb_top.dut.ana[h].verdict == VERDICT_UNREPAIRABLE);
    c13_tt_second_pass_changes :
    cover property (@(posedge clk) !tb_top.dut.march_busy && tb_top.dut.mem_ready &&
                    $past(tb_top.dut.ana[h].verdict) inside {VERDICT_CLEAN, VERDICT_REPAIR} &&
                    tb_top.dut.ana[h].verdict != $past(tb_top.dut.ana[h].verdict) &&
                    tb_top.dut.ana[h].verdict != VERDICT_NONE);
    c13_tt_cut_short_keeps :
    cover property (@(posedge clk) $past(tb_top.dut.tt_sel[h]) && !tb_top.dut.tt_sel[h] &&
                    !$past(tb_top.dut.tt_pass_evt) && !tb_top.dut.tt_pass_evt &&
                    tb_top.dut.ana[h].verdict != VERDICT_NONE);
    c13_tt_clean_pass_keeps :
    cover property (@(posedge clk) pass_clean && tb_top.dut.ana[h].verdict != VERDICT_NONE);

    // 16: fences and the transparent tester
    c16_fence_on_tested_stream :
    cover property (@(posedge clk) tb_top.dut.tt_sel[h] && tb_top.dut.fence[h/2] &&
                    !$past(tb_top.dut.fence[h/2]));
    c16_engine_on_fenced :
    cover property (@(posedge clk) tb_top.dut.mode[h] == MODE_FENCED &&
                    (tb_top.eng_hist_re[h] || tb_top.eng_hist_we[h]));
    c16_engine_on_unfenced :
    cover property (@(posedge clk) tb_top.dut.mode[h] == MODE_FUNC && |tb_top.dut.fence &&
                    (tb_top.eng_hist_re[h] || tb_top.eng_hist_we[h]));
  end

  c13_fence_from_tt_verdict :
  cover property (@(posedge clk) tb_top.dut.fence_evt && !tb_top.dut.march_busy &&
                  !$past(tb_top.dut.march_busy, 8) && tb_top.dut.mem_ready);

  // 15: fence sources and software control
  c15_fence_from_post :
  cover property (@(posedge clk) tb_top.dut.fence_evt && tb_top.dut.post_busy);
  c15_fence_from_software_run :
  cover property (@(posedge clk) tb_top.dut.fence_evt && run_software && tb_top.dut.mem_ready);
  c15_fence_set_unfenced :
  cover property (@(posedge clk) tb_top.dut.regs_sw.fence_set_we && tb_top.dut.fence == '0);
  c15_fence_set_fenced :
  cover property (@(posedge clk) tb_top.dut.regs_sw.fence_set_we && tb_top.dut.fence != '0);
  c15_fence_clr_lifts_table :
  cover property (@(posedge clk) $past(tb_top.dut.regs_sw.fence_clr_we) &&
                  $past(tb_top.dut.macro_fenced[NM-1:NH] != '0) &&
                  tb_top.dut.macro_fenced[NM-1:NH] == '0);
  c15_mce_cleared_fence_kept :
  cover property (@(posedge clk) $past(tb_top.mce) && !tb_top.mce && tb_top.dut.fence != '0);

  c16_sweep_passes_fenced :
  cover property (@(posedge clk) tb_top.dut.tt_pass_evt && tb_top.dut.regs_sw.tt_sweep &&
                  tb_top.dut.macro_fenced[NH-1:0] != '0);
  c16_fence_lost_with_reset :
  cover property (@(posedge clk) rst_fell && $past(tb_top.dut.fence != '0));
  c16_fence_restored_before_release :
  cover property (@(posedge clk) tb_top.dut.regs_sw.fence_set_we && tb_top.dut.wait_release);

  // 17: requests that meet
  logic apb_start;
  logic ack_prev = 1'b0;
  int unsigned since_ack_fall = 1000;

  assign apb_start = apb_done && !tb_top.pslverr && tb_top.pwrite &&
      tb_top.paddr[11:2] == 10'(REG_CTRL) && tb_top.pwdata[0];

  always @(posedge clk) begin
    ack_prev <= tb_top.qsc_ack;
    if (!tb_top.qsc_ack && ack_prev) since_ack_fall <= 0;
    else if (since_ack_fall < 1000) since_ack_fall <= since_ack_fall + 1;
  end

  c17_start_as_handshake_frees :
  cover property (@(posedge clk) apb_start && tb_top.mem_ready && since_ack_fall <= 2);
  c17_history_ecc_together :
  cover property (@(posedge clk) $countones(tb_top.ecc_ce[NH-1:0]) >= 3);

  // fence offsets in a hold window, clears placed after a raise
  for (genvar k = 0; k <= 4; k++) begin : g_hold_offset
    c18_fence_at_hold_offset :
    cover property (@(posedge clk) tb_top.fw_offset[0] == k || tb_top.fw_offset[1] == k);
  end

  for (genvar k = 0; k <= 8; k++) begin : g_clear_offset
    c19_clear_after_raise :
    cover property (@(posedge clk) tb_top.clear_offset_seen == k);
  end

endmodule

bind tb_top cmb_cover #(.CFG(CFG)) u_cover ();
