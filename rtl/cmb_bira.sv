module cmb_bira #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_start_i,
    input logic [NM-1:0] run_mask_i,
    input logic run_analyzed_i,
    input cmb_pkg::cmb_fail_rec_t [NM-1:0] rec_i,
    input logic run_done_i,
    input logic run_aborted_i,
    input cmb_pkg::cmb_remap_t [NM-1:0] remap_i,
    input logic defect_we_i,
    input logic [cmb_pkg::MACRO_IDX_W-1:0] defect_macro_i,
    input cmb_pkg::cmb_defect_t defect_i,
    output cmb_pkg::cmb_defect_t [NM-1:0] defect_o,
    output logic busy_o,
    output cmb_pkg::cmb_ana_t [NM-1:0] ana_o,
    output cmb_pkg::cmb_remap_t [NM-1:0] proposal_o
);

  import cmb_pkg::*;

  // one lane per active macro, to be raised by one for the transparent tester
  localparam int unsigned NUM_LANES = CFG.max_active;
  localparam int unsigned LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned STORE = CFG.fail_store;
  localparam int unsigned ROW_BITS = addr_width(max_depth(CFG));
  localparam int unsigned ALLOC_LAT = 4;
  localparam int unsigned STEP_LAST = NUM_LANES + ALLOC_LAT - 1;
  localparam int unsigned STEP_W = $clog2(STEP_LAST + 1);

  typedef logic [NM-1:0][COL_W-1:0] widths_t;

  function automatic widths_t macro_widths(cmb_cfg_t cfg);
    widths_t widths;
    for (int unsigned m = 0; m < NM; m++) begin
      widths[m] = COL_W'(macro_width(cfg, m));
    end
    return widths;
  endfunction

  localparam widths_t WIDTHS = macro_widths(CFG);

  typedef enum logic [1:0] {
    BIRA_IDLE,
    BIRA_RUN,
    BIRA_DRAIN,
    BIRA_ALLOC
  } bira_state_e;

  bira_state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic start;

  logic bind_pending_q;
  logic [NM-1:0] mask_q;
  logic [NUM_LANES-1:0][NM-1:0] bind_sel;
  logic [NUM_LANES-1:0][MACRO_IDX_W-1:0] bind_macro;
  logic [NUM_LANES-1:0][NM-1:0] bind_q;
  logic [NUM_LANES-1:0] lane_bound_q;
  logic [NUM_LANES-1:0][MACRO_IDX_W-1:0] lane_macro_q;

  cmb_fail_rec_t [NUM_LANES-1:0] rec_sel;
  cmb_remap_t [NUM_LANES-1:0] remap_sel;
  logic [NUM_LANES-1:0] rec_valid_q;
  logic [NUM_LANES-1:0] rec_multi_q;
  logic [NUM_LANES-1:0][ROW_BITS-1:0] rec_row_q;
  logic [NUM_LANES-1:0][COL_W-1:0] rec_col_q;
  cmb_remap_t [NUM_LANES-1:0] lane_remap_q;

  logic [NUM_LANES-1:0] lane_fail;
  logic [NUM_LANES-1:0] lane_overflow;
  logic [NUM_LANES-1:0] lane_unrepairable;
  logic [NUM_LANES-1:0][STORE-1:0] lane_entry_valid;
  logic [NUM_LANES-1:0][STORE-1:0][ROW_BITS-1:0] lane_entry_row;
  logic [NUM_LANES-1:0][STORE-1:0][COL_W-1:0] lane_entry_col;
  logic [NUM_LANES-1:0][1:0] lane_must_row_valid;
  logic [NUM_LANES-1:0][1:0][ROW_BITS-1:0] lane_must_row;
  logic [NUM_LANES-1:0] lane_must_col_valid;
  logic [NUM_LANES-1:0][COL_W-1:0] lane_must_col;
  logic [NUM_LANES-1:0][1:0] lane_spare_bad;
  logic [NUM_LANES-1:0][1:0] lane_spare_many;
  logic [NUM_LANES-1:0][1:0][COL_W-1:0] lane_spare_col;

  logic [LANE_W-1:0] alloc_lane;
  logic alloc_in_valid;
  logic [MACRO_IDX_W-1:0] alloc_in_macro;
  logic [COL_W-1:0] alloc_in_width;
  cmb_defect_t alloc_in_defect;
  logic alloc_valid;
  logic [MACRO_IDX_W-1:0] alloc_macro;
  cmb_ana_t alloc_ana;
  cmb_remap_t alloc_proposal;

  // invalid entries read as zero
  function automatic cmb_remap_t clean_fields(cmb_remap_t state);
    cmb_remap_t result;
    result = state;
    if (!state.row0_valid) result.row0 = '0;
    if (!state.row1_valid) result.row1 = '0;
    if (!state.col_valid) result.col = '0;
    return result;
  endfunction
  cmb_defect_t alloc_defect;

  cmb_ana_t [NM-1:0] ana_q;
  cmb_remap_t [NM-1:0] proposal_q;
  cmb_defect_t [NM-1:0] defect_q;

  assign start = run_start_i && run_analyzed_i;

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BIRA_IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        BIRA_IDLE: begin
          if (start) begin
            state_q <= BIRA_RUN;
          end
        end
        BIRA_RUN: begin
          if (run_done_i) begin
            state_q <= run_aborted_i ? BIRA_IDLE : BIRA_DRAIN;
          end
        end
        BIRA_DRAIN: begin
          state_q <= BIRA_ALLOC;
          step_q  <= '0;
        end
        BIRA_ALLOC: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(STEP_LAST)) begin
            state_q <= BIRA_IDLE;
          end
        end
        default: state_q <= BIRA_IDLE;
      endcase
    end
  end

  assign busy_o = state_q != BIRA_IDLE;

  // lane binding in macro order
  // the mask is registered before the count to keep the port off the path, so records are taken
  // from the second cycle after the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_pending_q <= 1'b0;
      mask_q         <= '0;
    end else begin
      bind_pending_q <= start;
      if (start) begin
        mask_q <= run_mask_i;
      end
    end
  end

  always_comb begin
    logic [NUM_LANES:0] token;
    token    = '0;
    token[0] = 1'b1;
    bind_sel = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        bind_sel[l][m] = mask_q[m] && token[l];
      end
      if (mask_q[m]) begin
        token = {token[NUM_LANES-1:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_q <= '0;
    end else if (start) begin
      bind_q <= '0;
    end else if (bind_pending_q) begin
      bind_q <= bind_sel;
    end
  end

  // lane macro indices are needed only at allocation, so they are taken from bind_q a cycle later
  always_comb begin
    bind_macro = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (bind_q[l][m]) begin
          bind_macro[l] = bind_macro[l] | MACRO_IDX_W'(m);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_bound_q <= '0;
      lane_macro_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        lane_bound_q[l] <= |bind_q[l];
      end
      lane_macro_q <= bind_macro;
    end
  end

  // record and repair state of each lane's macro
  always_comb begin
    rec_sel   = '0;
    remap_sel = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (bind_q[l][m]) begin
          rec_sel[l]   = rec_sel[l] | rec_i[m];
          remap_sel[l] = remap_sel[l] | remap_i[m];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        rec_valid_q[l] <= (state_q == BIRA_RUN) && rec_sel[l].valid && rec_sel[l].fail;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      rec_multi_q[l]  <= rec_sel[l].multi;
      rec_row_q[l]    <= rec_sel[l].row[ROW_BITS-1:0];
      rec_col_q[l]    <= rec_sel[l].col;
      lane_remap_q[l] <= remap_sel[l];
    end
  end

  // lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    cmb_bira_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (start),
        .rec_valid_i      (rec_valid_q[l]),
        .rec_multi_i      (rec_multi_q[l]),
        .rec_row_i        (rec_row_q[l]),
        .rec_col_i        (rec_col_q[l]),
        .spare_row_valid_i({lane_remap_q[l].row1_valid, lane_remap_q[l].row0_valid}),
        .spare_row_i      ({lane_remap_q[l].row1, lane_remap_q[l].row0}),
        .fail_o           (lane_fail[l]),
        .overflow_o       (lane_overflow[l]),
        .unrepairable_o   (lane_unrepairable[l]),
        .entry_valid_o    (lane_entry_valid[l]),
        .entry_row_o      (lane_entry_row[l]),
        .entry_col_o      (lane_entry_col[l]),
        .must_row_valid_o (lane_must_row_valid[l]),
        .must_row_o       (lane_must_row[l]),
        .must_col_valid_o (lane_must_col_valid[l]),
        .must_col_o       (lane_must_col[l]),
        .spare_bad_o      (lane_spare_bad[l]),
        .spare_many_o     (lane_spare_many[l]),
        .spare_col_o      (lane_spare_col[l])
    );
  end

  // allocation, one lane a cycle
  assign alloc_lane = LANE_W'(step_q);
  assign alloc_in_valid = (state_q == BIRA_ALLOC) && (32'(step_q) < NUM_LANES) &&
      lane_bound_q[alloc_lane];
  assign alloc_in_macro = lane_macro_q[alloc_lane];

  always_comb begin
    alloc_in_width  = '0;
    alloc_in_defect = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (bind_q[alloc_lane][m]) begin
        alloc_in_width  = alloc_in_width | WIDTHS[m];
        alloc_in_defect = alloc_in_defect | defect_q[m];
      end
    end
  end

  cmb_bira_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (alloc_in_valid),
      .macro_i         (alloc_in_macro),
      .width_i         (alloc_in_width),
      .fail_i          (lane_fail[alloc_lane]),
      .overflow_i      (lane_overflow[alloc_lane]),
      .unrepairable_i  (lane_unrepairable[alloc_lane]),
      .entry_valid_i   (lane_entry_valid[alloc_lane]),
      .entry_row_i     (lane_entry_row[alloc_lane]),
      .entry_col_i     (lane_entry_col[alloc_lane]),
      .must_row_valid_i(lane_must_row_valid[alloc_lane]),
      .must_row_i      (lane_must_row[alloc_lane]),
      .must_col_valid_i(lane_must_col_valid[alloc_lane]),
      .must_col_i      (lane_must_col[alloc_lane]),
      .spare_bad_i     (lane_spare_bad[alloc_lane]),
      .spare_many_i    (lane_spare_many[alloc_lane]),
      .spare_col_i     (lane_spare_col[alloc_lane]),
      .remap_i         (lane_remap_q[alloc_lane]),
      .defect_i        (alloc_in_defect),
      .valid_o         (alloc_valid),
      .macro_o         (alloc_macro),
      .ana_o           (alloc_ana),
      .proposal_o      (alloc_proposal),
      .defect_o        (alloc_defect)
  );

  // per-macro results and spare defects
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ana_q      <= '0;
      proposal_q <= '0;
      defect_q   <= '0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (start && run_mask_i[m]) begin
          ana_q[m]      <= '0;
          proposal_q[m] <= '0;
        end
        if (alloc_valid && (32'(alloc_macro) == m)) begin
          ana_q[m]      <= alloc_ana;
          proposal_q[m] <= clean_fields(alloc_proposal);
          defect_q[m]   <= alloc_defect;
        end
        if (defect_we_i && (32'(defect_macro_i) == m)) begin
          defect_q[m] <= defect_i;
        end
      end
    end
  end

  assign ana_o      = ana_q;
  assign proposal_o = proposal_q;
  assign defect_o   = defect_q;

  // record fields the analysis does not use
  logic unused_rec;
  always_comb begin
    unused_rec = 1'b0;
    for (int unsigned m = 0; m < NM; m++) begin
      unused_rec = unused_rec ^ (^rec_i[m].elem) ^ (^rec_i[m].opi) ^ (^(rec_i[m].row >> ROW_BITS));
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_start_when_idle :
  assert property (run_start_i |-> state_q == BIRA_IDLE);

  logic [NM-1:0] rec_valid_vector;
  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      rec_valid_vector[m] = rec_i[m].valid;
    end
  end

  a_no_record_while_binding :
  assert property (bind_pending_q |-> !(|(mask_q & rec_valid_vector)));

  a_mask_fits_lanes :
  assert property (start |-> $countones(run_mask_i) <= NUM_LANES);

  a_aborted_with_done :
  assert property (run_aborted_i |-> run_done_i);

  a_result_while_busy :
  assert property (alloc_valid |-> state_q == BIRA_ALLOC);

  logic [NM-1:0] bound_macros;
  always_comb begin
    bound_macros = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      bound_macros = bound_macros | bind_q[l];
    end
  end

  a_result_bound_macro :
  assert property (alloc_valid |-> 32'(alloc_macro) < NM && |(bound_macros & (NM'(1) << alloc_macro)));

  a_result_before_idle :
  assert property (state_q == BIRA_ALLOC && step_q == STEP_W'(STEP_LAST) |-> alloc_valid ||
      !lane_bound_q[NUM_LANES-1]);

  a_busy_bounded :
  assert property (state_q == BIRA_DRAIN |-> ##(STEP_LAST+2) state_q == BIRA_IDLE);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_checks
    a_bind_onehot :
    assert property ($onehot0(bind_q[l]));

    if (l > 0) begin : g_packed
      a_lanes_packed :
      assert property (lane_bound_q[l] |-> lane_bound_q[l-1]);
    end
  end
`endif

endmodule
