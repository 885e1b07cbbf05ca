module cmb_regs #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // apb4
    input  logic                                           psel_i,
    input  logic                                           penable_i,
    input  logic                                           pwrite_i,
    input  logic                   [                 11:0] paddr_i,
    input  logic                   [                 31:0] pwdata_i,
    input  logic                   [                  3:0] pstrb_i,
    // protection is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic                   [                  2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   [                 31:0] prdata_o,
    output logic                                           pready_o,
    output logic                                           pslverr_o,
    // bridge
    input  cmb_pkg::cmb_bus_req_t                          tap_req_i,
    output logic                                           tap_ack_o,
    output cmb_pkg::cmb_bus_rsp_t                          tap_rsp_o,
    // straps
    input  logic                   [cmb_pkg::BUDGET_W-1:0] post_budget_i,
    // units
    input  cmb_pkg::cmb_regs_in_t                          hw_i,
    output cmb_pkg::cmb_regs_out_t                         sw_o,
    output logic                                           irq_o,
    // tap snapshots
    output logic                   [cmb_pkg::STATUS_W-1:0] status_word_o,
    output logic                   [  cmb_pkg::DIAG_W-1:0] diag_word_o
);

  import cmb_pkg::*;
  import cmb_regs_pkg::*;

  localparam int unsigned NUM_MACROS = num_macros(CFG);
  localparam int unsigned PROG_DEPTH = (CFG.prog_depth < 16) ? CFG.prog_depth : 16;
  localparam int unsigned SPAN_W = ROW_W + 1;
  localparam int unsigned COUNT_W = $clog2(NUM_MACROS + 1);
  localparam logic [BUDGET_W-1:0] MAX_ACTIVE = BUDGET_W'(CFG.max_active);
  localparam logic [TT_WORD_W-1:0] TT_LAST = TT_WORD_W'(CFG.hist_depth - 1);
  localparam logic [NUM_EVENTS-1:0] EVENT_BITS = '1;

  // reset values of the run-time settings
  localparam logic [15:0] QSC_TIMEOUT_RESET = 16'd1024;
  localparam logic [23:0] SLICE_PERIOD_RESET = 24'd0;
  localparam logic [7:0] ECC_THRESH_RESET = 8'd16;

  // logical depth and width of each macro, for the checks of a REPAIR write
  typedef logic [MAX_MACROS-1:0][ROW_W-1:0] depths_t;
  typedef logic [MAX_MACROS-1:0][COL_W-1:0] widths_t;

  function automatic depths_t macro_depths(cmb_cfg_t cfg);
    depths_t depths;
    depths = '0;
    for (int unsigned i = 0; i < num_macros(cfg); i++) depths[i] = ROW_W'(macro_depth(cfg, i));
    return depths;
  endfunction

  function automatic widths_t macro_widths(cmb_cfg_t cfg);
    widths_t widths;
    widths = '0;
    for (int unsigned i = 0; i < num_macros(cfg); i++) widths[i] = COL_W'(macro_width(cfg, i));
    return widths;
  endfunction

  localparam depths_t DEPTHS = macro_depths(CFG);
  localparam widths_t WIDTHS = macro_widths(CFG);

  // register state
  logic                        lock_q;
  logic      [            2:0] run_cfg_q;
  logic      [ NUM_EVENTS-1:0] event_q;
  logic      [ NUM_EVENTS-1:0] irq_en_q;
  logic      [   BUDGET_W-1:0] budget_q;
  logic                        budget_load_q;
  logic      [ NUM_MACROS-1:0] mask_q;
  logic      [     SKIP_W-1:0] skip_q;
  logic      [      ROW_W-1:0] addr_lo_q;
  logic      [      ROW_W-1:0] addr_hi_q;
  logic      [ MAX_PWIDTH-1:0] cmp_mask_q;
  logic      [ NUM_MACROS-1:0] proto_err_q;
  logic                        start_q;
  logic                        start_pend_q;
  logic                        abort_q;
  logic                        release_q;
  logic                        prog_we_q;
  logic      [            3:0] prog_idx_q;
  cmb_elem_t                   prog_wdata_q;
  logic                        apb_ready_q;
  logic                        tap_ack_q;
  logic                        rsp_err_q;
  logic      [           31:0] rsp_rdata_q;
  logic      [   STATUS_W-1:0] status_word_q;
  logic                        tt_sweep_q;
  logic      [MACRO_IDX_W-1:0] tt_target_q;
  logic                        tt_target_go_q;
  logic      [  TT_WORD_W-1:0] tt_lo_q;
  logic      [  TT_WORD_W-1:0] tt_hi_q;
  logic      [           15:0] qsc_timeout_q;
  logic      [           23:0] slice_period_q;
  logic      [            7:0] ecc_thresh_q;
  logic                        slice_period_we_q;
  logic                        repair_we_q;
  logic      [MACRO_IDX_W-1:0] repair_idx_q;
  logic      [           15:0] prog_fresh_q;
  logic      [ NUM_MACROS-1:0] repair_fresh_q;
  cmb_remap_t                  repair_wdata_q;

  // apb request
  // The request is taken in the setup phase, so that the decode starts from flops and not
  // from the APB ports. It is still served in the first access cycle.
  logic                        apb_take;
  logic                        apb_req_q;
  logic                        apb_write_q;
  logic      [    INDEX_W-1:0] apb_index_q;
  logic      [           31:0] apb_wdata_q;
  logic                        apb_strb_ok_q;

  assign apb_take = psel_i & ~apb_req_q & ~apb_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) apb_req_q <= 1'b0;
    else apb_req_q <= apb_take;
  end

  always_ff @(posedge clk_i) begin
    if (apb_take) begin
      apb_write_q   <= pwrite_i;
      apb_index_q   <= paddr_i[REG_ADDR_W-1:2];
      apb_wdata_q   <= pwdata_i;
      apb_strb_ok_q <= pstrb_i == 4'hF;
    end
  end

  // access select, apb first
  logic               apb_access;
  logic               tap_access;
  logic               acc_valid;
  logic               acc_write;
  logic [INDEX_W-1:0] acc_index;
  logic [       31:0] acc_wdata;
  logic               acc_strb_ok;

  assign apb_access  = apb_req_q;
  assign tap_access  = tap_req_i.valid & ~tap_ack_q & ~apb_access;
  assign acc_valid   = apb_access | tap_access;
  assign acc_write   = apb_access ? apb_write_q : tap_req_i.write;
  assign acc_index   = apb_access ? apb_index_q : tap_req_i.addr[REG_ADDR_W-1:2];
  assign acc_wdata   = apb_access ? apb_wdata_q : tap_req_i.wdata;
  assign acc_strb_ok = ~apb_access | apb_strb_ok_q;

  // read decode
  // The APB index is decoded in the setup phase along with the request, so that the read mux
  // starts from one-hot flops. The bridge index comes from flops of the bridge and is decoded
  // in the access cycle.
  read_sel_t apb_read_sel_q;
  read_sel_t acc_read_sel;

  always_ff @(posedge clk_i) begin
    if (apb_take) apb_read_sel_q <= read_select(paddr_i[REG_ADDR_W-1:2]);
  end

  assign acc_read_sel = apb_access ? apb_read_sel_q : read_select(tap_req_i.addr[REG_ADDR_W-1:2]);

  // unit state seen by the rules
  logic run_active;
  logic post_active;
  logic prog_open;

  assign run_active  = hw_i.run_busy | start_pend_q;
  assign post_active = hw_i.post_busy | hw_i.fuse_busy;
  assign prog_open   = ~run_active & ~post_active & (hw_i.mem_ready | hw_i.wait_release);

  // effective last row of a software run
  function automatic logic [ROW_W-1:0] last_row(logic [NUM_MACROS-1:0] mask, logic phys,
                                                logic [ROW_W-1:0] hi);
    logic [SPAN_W-1:0] span;
    logic [SPAN_W-1:0] span_last;
    span = '0;
    for (int unsigned i = 0; i < NUM_MACROS; i++) begin
      if (mask[i] && SPAN_W'(macro_depth(CFG, i)) > span) span = SPAN_W'(macro_depth(CFG, i));
    end
    if (phys) span = span + SPAN_W'(2);
    span_last = span - SPAN_W'(1);
    return ({1'b0, hi} < span_last) ? hi : span_last[ROW_W-1:0];
  endfunction

  logic [ROW_W-1:0] eff_hi;

  assign eff_hi = last_row(mask_q, run_cfg_q[CFG_PHYS], addr_hi_q);

  // ADDR_LO above the effective last row, or MASK zero. Each macro's depth is compared with
  // ADDR_LO on its own, so the check is not a chain through every macro as the search is.
  function automatic logic range_check(logic [NUM_MACROS-1:0] mask, logic phys,
                                       logic [ROW_W-1:0] lo, logic [ROW_W-1:0] hi);
    logic [NUM_MACROS-1:0] fits;
    for (int unsigned i = 0; i < NUM_MACROS; i++) begin
      fits[i] = SPAN_W'(lo) < SPAN_W'(macro_depth(CFG, i)) + (phys ? SPAN_W'(2) : SPAN_W'(0));
    end
    return lo > hi || (mask & fits) == '0;
  endfunction

  // The row range of a software run is registered so that the START check does not sit behind
  // the depth search. A START can follow a write of the other port in the next cycle, so the
  // range is kept both as the registers stand and as the write of the cycle leaves them, and
  // the flop of an accepted write picks one.
  logic [ROW_W-1:0] eff_hi_q;
  logic             range_held_q;
  logic             range_written_q;
  logic             wrote_q;
  logic             range_bad;

  assign range_bad = wrote_q ? range_written_q : range_held_q;

  // macros named by a mask write
  logic [COUNT_W-1:0] mask_count;

  always_comb begin
    mask_count = '0;
    for (int unsigned i = 0; i < NUM_MACROS; i++) mask_count = mask_count + COUNT_W'(acc_wdata[i]);
  end

  // a REPAIR write keeps to the fuse load's rules, and invalid entries are written as zero
  cmb_remap_t repair_word;
  cmb_remap_t repair_clean;
  logic       repair_fields_ok;

  always_comb begin
    logic [ROW_W-1:0] depth;
    logic [COL_W-1:0] width;
    repair_word = cmb_remap_t'(acc_wdata);
    depth = DEPTHS[acc_index[4:0]];
    width = WIDTHS[acc_index[4:0]];
    repair_fields_ok =
        (!repair_word.row0_valid || ROW_W'(repair_word.row0) < depth) &&
        (!repair_word.row1_valid || ROW_W'(repair_word.row1) < depth) &&
        !(repair_word.row0_valid && repair_word.row1_valid &&
          repair_word.row0 == repair_word.row1) &&
        (!repair_word.col_valid || repair_word.col <= width);
    repair_clean = repair_word;
    if (!repair_word.row0_valid) repair_clean.row0 = '0;
    if (!repair_word.row1_valid) repair_clean.row1 = '0;
    if (!repair_word.col_valid) repair_clean.col = '0;
  end

  // write rules
  logic        mapped;
  logic        writable;
  logic        rule_refuse;
  logic [31:0] read_word;
  logic        refuse;
  logic        wr_ok;
  logic [ 3:0] prog_index;
  logic [ 4:0] macro_index;

  assign prog_index  = acc_index[3:0];
  assign macro_index = acc_index[4:0];

  always_comb begin
    writable    = 1'b1;
    rule_refuse = 1'b0;

    unique case (acc_index)
      IDX_CTRL: begin
        rule_refuse = acc_wdata[CTRL_START] &
            (run_active | post_active | ~hw_i.start_ok | ~|mask_q | range_bad);
      end
      IDX_RUN_CFG, IDX_SKIP, IDX_ADDR_LO, IDX_ADDR_HI, IDX_CMP_MASK0, IDX_CMP_MASK1,
          IDX_CMP_MASK2: begin
        rule_refuse = run_active;
      end
      IDX_EVENT, IDX_IRQ_EN, IDX_FENCE_SET, IDX_FENCE_CLR, IDX_MCE, IDX_QSC_TIMEOUT,
          IDX_SLICE_PERIOD, IDX_ECC_THRESH, IDX_PROTO_ERR, IDX_TT_CTRL: begin
      end
      IDX_BUDGET: begin
        rule_refuse = (acc_wdata[BUDGET_W-1:0] == '0) | (acc_wdata[BUDGET_W-1:0] > MAX_ACTIVE);
      end
      IDX_MASK: rule_refuse = run_active | (32'(mask_count) > CFG.max_active);
      IDX_TT_LO: rule_refuse = acc_wdata[TT_WORD_W-1:0] > tt_hi_q;
      IDX_TT_HI: begin
        rule_refuse = (acc_wdata[TT_WORD_W-1:0] < tt_lo_q) |
            (32'(acc_wdata[TT_WORD_W-1:0]) >= CFG.hist_depth);
      end
      default: begin
        if (acc_index[INDEX_W-1:4] == IDX_PROG0[INDEX_W-1:4] && 32'(prog_index) < PROG_DEPTH) begin
          rule_refuse = ~prog_open;
        end else if (acc_index[INDEX_W-1:5] == IDX_REPAIR0[INDEX_W-1:5] &&
                     32'(macro_index) < NUM_MACROS) begin
          rule_refuse = ~hw_i.wait_release | run_active | hw_i.repair_busy | ~repair_fields_ok;
        end else begin
          writable = 1'b0;
        end
      end
    endcase
  end

  cmb_regs_read #(
      .CFG(CFG)
  ) u_read (
      .sel_i         (acc_read_sel),
      .hw_i          (hw_i),
      .run_active_i  (run_active),
      .post_active_i (post_active),
      .lock_i        (lock_q),
      .run_cfg_i     (run_cfg_q),
      .event_i       (event_q),
      .irq_en_i      (irq_en_q),
      .budget_i      (budget_q),
      .mask_i        (mask_q),
      .skip_i        (skip_q),
      .addr_lo_i     (addr_lo_q),
      .addr_hi_i     (addr_hi_q),
      .cmp_mask_i    (cmp_mask_q),
      .proto_err_i   (proto_err_q),
      .tt_sweep_i    (tt_sweep_q),
      .tt_target_i   (tt_target_q),
      .tt_lo_i       (tt_lo_q),
      .tt_hi_i       (tt_hi_q),
      .qsc_timeout_i (qsc_timeout_q),
      .slice_period_i(slice_period_q),
      .ecc_thresh_i  (ecc_thresh_q),
      .prog_fresh_i  (prog_fresh_q),
      .prog_wdata_i  (prog_wdata_q),
      .repair_fresh_i(repair_fresh_q),
      .repair_wdata_i(repair_wdata_q),
      .mapped_o      (mapped),
      .read_word_o   (read_word)
  );

  assign refuse = acc_valid & (~mapped | (acc_write & (~writable | ~acc_strb_ok | rule_refuse)));
  assign wr_ok  = acc_valid & acc_write & ~refuse;

  // range as the write of this cycle would leave it
  logic range_written;

  always_comb begin
    logic [NUM_MACROS-1:0] mask;
    logic                  phys;
    logic [     ROW_W-1:0] lo;
    logic [     ROW_W-1:0] hi;
    mask = (acc_index == IDX_MASK) ? acc_wdata[NUM_MACROS-1:0] : mask_q;
    phys = (acc_index == IDX_RUN_CFG) ? acc_wdata[CFG_PHYS] : run_cfg_q[CFG_PHYS];
    lo = (acc_index == IDX_ADDR_LO) ? acc_wdata[ROW_W-1:0] : addr_lo_q;
    hi = (acc_index == IDX_ADDR_HI) ? acc_wdata[ROW_W-1:0] : addr_hi_q;
    range_written = range_check(mask, phys, lo, hi);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eff_hi_q        <= '0;
      range_held_q    <= 1'b1;
      range_written_q <= 1'b1;
      wrote_q         <= 1'b0;
    end else begin
      eff_hi_q        <= eff_hi;
      range_held_q    <= range_check(mask_q, run_cfg_q[CFG_PHYS], addr_lo_q, addr_hi_q);
      range_written_q <= range_written;
      wrote_q         <= wr_ok;
    end
  end

  // events
  logic [NUM_EVENTS-1:0] event_set;
  logic [NUM_EVENTS-1:0] event_clear;
  logic [NUM_EVENTS-1:0] event_d;

  always_comb begin
    event_set = '0;
    event_set[EV_RUN_DONE] = hw_i.run_done_evt;
    event_set[EV_RUN_FAIL] = hw_i.run_done_evt & hw_i.run_fail;
    event_set[EV_POST_DONE] = hw_i.post_done_evt;
    event_set[EV_POST_FAIL] = hw_i.post_done_evt & hw_i.post_fail;
    event_set[EV_CMD_REJECT] = refuse;
    event_set[EV_PROTO_ERR] = |hw_i.proto_err_evt[NUM_MACROS-1:0];
    event_set[EV_FUSE_ERR] = hw_i.fuse_err_evt;
    event_set[EV_TT_FAIL] = hw_i.tt_fail_evt;
    event_set[EV_TT_PASS] = hw_i.tt_pass_evt;
    event_set[EV_REPAIR] = hw_i.repair_evt;
    event_set[EV_ECC] = hw_i.ecc_evt;
    event_set[EV_FENCE] = hw_i.fence_evt;
    event_set[EV_QSC_TIMEOUT] = hw_i.qsc_timeout_evt;
    event_clear = (wr_ok && acc_index == IDX_EVENT) ? acc_wdata[NUM_EVENTS-1:0] : '0;
    event_d = (event_q & ~event_clear) | event_set;
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      run_cfg_q <= '0;
      event_q <= '0;
      irq_en_q <= '0;
      budget_q <= MAX_ACTIVE;
      budget_load_q <= 1'b1;
      mask_q <= '0;
      skip_q <= '0;
      addr_lo_q <= '0;
      addr_hi_q <= '1;
      cmp_mask_q <= '0;
      proto_err_q <= '0;
      tt_sweep_q <= 1'b0;
      tt_target_q <= '0;
      tt_lo_q <= '0;
      tt_hi_q <= TT_LAST;
      qsc_timeout_q <= QSC_TIMEOUT_RESET;
      slice_period_q <= SLICE_PERIOD_RESET;
      ecc_thresh_q <= ECC_THRESH_RESET;
    end else begin
      event_q <= event_d;
      proto_err_q <= proto_err_q | hw_i.proto_err_evt[NUM_MACROS-1:0];
      budget_load_q <= 1'b0;

      // a software write in the first cycle wins over the strap
      if (budget_load_q) begin
        if (post_budget_i == '0 || post_budget_i > MAX_ACTIVE) budget_q <= MAX_ACTIVE;
        else budget_q <= post_budget_i;
      end

      if (wr_ok) begin
        unique case (acc_index)
          IDX_CTRL: lock_q <= acc_wdata[CTRL_LOCK];
          IDX_RUN_CFG: run_cfg_q <= acc_wdata[2:0];
          IDX_IRQ_EN: irq_en_q <= acc_wdata[NUM_EVENTS-1:0] & EVENT_BITS;
          IDX_BUDGET: budget_q <= acc_wdata[BUDGET_W-1:0];
          IDX_MASK: mask_q <= acc_wdata[NUM_MACROS-1:0];
          IDX_SKIP: skip_q <= acc_wdata[SKIP_W-1:0];
          IDX_ADDR_LO: addr_lo_q <= acc_wdata[ROW_W-1:0];
          IDX_ADDR_HI: addr_hi_q <= acc_wdata[ROW_W-1:0];
          IDX_CMP_MASK0: cmp_mask_q[31:0] <= acc_wdata;
          IDX_CMP_MASK1: cmp_mask_q[63:32] <= acc_wdata;
          IDX_CMP_MASK2: cmp_mask_q[MAX_PWIDTH-1:64] <= acc_wdata[MAX_PWIDTH-65:0];
          IDX_TT_CTRL: begin
            tt_sweep_q  <= acc_wdata[TT_SWEEP];
            tt_target_q <= acc_wdata[TT_TARGET+:MACRO_IDX_W];
          end
          IDX_TT_LO: tt_lo_q <= acc_wdata[TT_WORD_W-1:0];
          IDX_TT_HI: tt_hi_q <= acc_wdata[TT_WORD_W-1:0];
          IDX_QSC_TIMEOUT: qsc_timeout_q <= acc_wdata[15:0];
          IDX_SLICE_PERIOD: slice_period_q <= acc_wdata[23:0];
          IDX_ECC_THRESH: ecc_thresh_q <= acc_wdata[7:0];
          IDX_PROTO_ERR: begin
            proto_err_q <= (proto_err_q & ~acc_wdata[NUM_MACROS-1:0]) |
                hw_i.proto_err_evt[NUM_MACROS-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // commands
  logic ctrl_write;
  logic prog_write;
  logic repair_write;
  logic fence_set_we_q;
  logic fence_clr_we_q;
  logic mce_clr_q;
  logic [NUM_STREAMS_MAX-1:0] fence_bits_q;

  assign ctrl_write = wr_ok & (acc_index == IDX_CTRL);
  assign prog_write = wr_ok & (acc_index[INDEX_W-1:4] == IDX_PROG0[INDEX_W-1:4]);
  assign repair_write = wr_ok & (acc_index[INDEX_W-1:5] == IDX_REPAIR0[INDEX_W-1:5]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      start_pend_q <= 1'b0;
      abort_q <= 1'b0;
      release_q <= 1'b0;
      prog_we_q <= 1'b0;
      tt_target_go_q <= 1'b0;
      fence_set_we_q <= 1'b0;
      fence_clr_we_q <= 1'b0;
      mce_clr_q <= 1'b0;
      slice_period_we_q <= 1'b0;
      repair_we_q <= 1'b0;
      prog_fresh_q <= '0;
      repair_fresh_q <= '0;
    end else begin
      start_q <= ctrl_write & acc_wdata[CTRL_START];
      abort_q <= ctrl_write & acc_wdata[CTRL_ABORT];
      release_q <= ctrl_write & acc_wdata[CTRL_RELEASE];
      prog_we_q <= prog_write;
      tt_target_go_q <= wr_ok & (acc_index == IDX_TT_CTRL) & acc_wdata[TT_TARGET_GO];
      fence_set_we_q <= wr_ok & (acc_index == IDX_FENCE_SET);
      fence_clr_we_q <= wr_ok & (acc_index == IDX_FENCE_CLR);
      mce_clr_q <= wr_ok & (acc_index == IDX_MCE) & acc_wdata[0];
      slice_period_we_q <= wr_ok & (acc_index == IDX_SLICE_PERIOD);
      repair_we_q <= repair_write;
      prog_fresh_q <= prog_write ? 16'(1) << prog_index : '0;
      repair_fresh_q <= repair_write ? NUM_MACROS'(1) << macro_index : '0;

      // run_busy is held here from the accepted start until the unit shows it
      if (ctrl_write && acc_wdata[CTRL_START]) start_pend_q <= 1'b1;
      else if (hw_i.run_busy || hw_i.run_done_evt) start_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prog_write) begin
      prog_idx_q   <= prog_index;
      prog_wdata_q <= acc_wdata[ELEM_WORD_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid) fence_bits_q <= acc_wdata[NUM_STREAMS_MAX-1:0];
  end

  always_ff @(posedge clk_i) begin
    if (repair_write) begin
      repair_idx_q   <= macro_index;
      repair_wdata_q <= repair_clean;
    end
  end

  // responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_ready_q <= 1'b0;
      tap_ack_q   <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      apb_ready_q <= apb_access;
      tap_ack_q   <= tap_access;
      // A refused read is unmapped and already reads zero, which keeps the write rules off the
      // read data path.
      if (acc_valid) begin
        rsp_err_q   <= refuse;
        rsp_rdata_q <= acc_write ? '0 : read_word;
      end
    end
  end

  assign pready_o = apb_ready_q;
  assign pslverr_o = apb_ready_q & rsp_err_q;
  assign prdata_o = rsp_rdata_q;
  assign tap_ack_o = tap_ack_q;
  assign tap_rsp_o.err = rsp_err_q;
  assign tap_rsp_o.rdata = rsp_rdata_q;

  // unit outputs
  always_comb begin
    sw_o = '0;
    sw_o.start = start_q;
    sw_o.run.mask[NUM_MACROS-1:0] = mask_q;
    sw_o.run.builtin = run_cfg_q[CFG_BUILTIN];
    sw_o.run.stop_on_fail = run_cfg_q[CFG_STOP_ON_FAIL];
    sw_o.run.phys = run_cfg_q[CFG_PHYS];
    sw_o.run.software = 1'b1;
    sw_o.run.addr_lo = addr_lo_q;
    sw_o.run.addr_hi = eff_hi_q;
    sw_o.run.skip = skip_q;
    sw_o.cmp_mask = cmp_mask_q;
    sw_o.abort_run = abort_q;
    sw_o.release_mem = release_q;
    sw_o.lock = lock_q;
    sw_o.budget = budget_q;
    sw_o.prog_we = prog_we_q;
    sw_o.prog_idx = prog_idx_q;
    sw_o.prog_wdata = prog_wdata_q;
    sw_o.tt_sweep = tt_sweep_q;
    sw_o.tt_target = tt_target_q;
    sw_o.tt_target_go = tt_target_go_q;
    sw_o.tt_lo = tt_lo_q;
    sw_o.tt_hi = tt_hi_q;
    sw_o.fence_set_we = fence_set_we_q;
    sw_o.fence_set = fence_bits_q;
    sw_o.fence_clr_we = fence_clr_we_q;
    sw_o.fence_clr = fence_bits_q;
    sw_o.mce_clr = mce_clr_q;
    sw_o.repair_we = repair_we_q;
    sw_o.repair_idx = repair_idx_q;
    sw_o.repair_wdata = repair_wdata_q;
    sw_o.qsc_timeout = qsc_timeout_q;
    sw_o.slice_period_we = slice_period_we_q;
    sw_o.slice_period = slice_period_q;
    sw_o.ecc_thresh = ecc_thresh_q;
  end

  assign irq_o = |(event_q & irq_en_q);

  // tap snapshots, registered from one cycle so run_done and run_fail stay paired
  logic [STATUS_W-1:0] status_word_d;

  always_comb begin
    status_word_d = '0;
    status_word_d[3] = run_active;
    status_word_d[4] = event_d[EV_RUN_DONE];
    status_word_d[5] = hw_i.run_fail;
    status_word_d[6] = post_active;
    status_word_d[7] = hw_i.mem_ready;
    status_word_d[8] = hw_i.post_fail;
    status_word_d[9] = hw_i.capture.valid;
    status_word_d[10] = hw_i.run_stopped;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) status_word_q <= '0;
    else status_word_q <= status_word_d;
  end

  assign status_word_o = status_word_q;
  assign diag_word_o   = {hw_i.capture, hw_i.run_fails};

`ifndef SYNTHESIS
  // disable iff reads the reset as a synchronous input
  // verilator lint_off SYNCASYNCNET
  // apb
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> $past(psel_i && penable_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_q |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   psel_i && penable_i && !pready_o |=> psel_i && penable_i &&
                   $stable(
      {pwrite_i, paddr_i, pwdata_i, pstrb_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pready_o && (pwrite_i || pslverr_o) |-> prdata_o == '0);

  // read decode
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acc_valid |-> acc_read_sel == read_select(acc_index));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acc_valid && !acc_write && !mapped |-> read_word == '0);

  // bridge
  assert property (@(posedge clk_i) disable iff (!rst_ni) tap_ack_o |-> tap_req_i.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tap_ack_o |=> !tap_ack_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tap_req_i.valid && !tap_ack_o |=> tap_req_i.valid && $stable(
      tap_req_i
  ));

  // a START is refused on the documented rule, with the range of the registers of this cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acc_valid && acc_write && acc_strb_ok && acc_index == IDX_CTRL &&
                   acc_wdata[CTRL_START] |-> refuse == (run_active || post_active ||
                   !hw_i.start_ok || mask_q == '0 || addr_lo_q > eff_hi));

  // one access a cycle, start only from an accepted write
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(apb_access && tap_access));
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_o.start |-> $past(wr_ok));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_o.repair_we |-> $past(hw_i.wait_release && !hw_i.repair_busy));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_o.repair_we |-> 32'(sw_o.repair_idx) < NUM_MACROS);
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(event_q & irq_en_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
