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
    input cmb_pkg::cmb_remap_t [NM-1:0] pend_i,
    input logic defect_we_i,
    input logic [cmb_pkg::MACRO_IDX_W-1:0] defect_macro_i,
    input cmb_pkg::cmb_defect_t defect_i,
    input logic tt_pass_start_i,
    input logic [4:0] tt_macro_i,
    input cmb_pkg::cmb_fail_rec_t tt_rec_i,
    input logic tt_pass_end_i,
    output cmb_pkg::cmb_defect_t [NM-1:0] defect_o,
    output logic busy_o,
    output cmb_pkg::cmb_ana_t [NM-1:0] ana_o,
    output logic [NM-1:0] ana_we_o,
    output logic [NM-1:0] ana_seeded_o,
    output cmb_pkg::cmb_remap_t [NM-1:0] proposal_o
);

  import cmb_pkg::*;

  // one lane per active macro and the transparent lane last
  localparam int unsigned RUN_LANES = CFG.max_active;
  localparam int unsigned TT_LANE = RUN_LANES;
  localparam int unsigned NUM_LANES = RUN_LANES + 1;
  localparam int unsigned STORE = CFG.fail_store;
  localparam int unsigned ROW_BITS = addr_width(max_depth(CFG));
  localparam int unsigned ALLOC_LAT = 6;
  localparam int unsigned STEP_LAST = RUN_LANES + ALLOC_LAT - 1;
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
  logic [RUN_LANES-1:0][NM-1:0] bind_sel;
  logic [NUM_LANES-1:0][MACRO_IDX_W-1:0] bind_macro;
  logic [NUM_LANES-1:0][NM-1:0] bind_q;
  logic [NUM_LANES-1:0] lane_bound_q;
  logic [NUM_LANES-1:0][MACRO_IDX_W-1:0] lane_macro_q;

  cmb_fail_rec_t [NUM_LANES-1:0] rec_sel;
  cmb_remap_t [NUM_LANES-1:0] remap_sel;
  cmb_remap_t [NUM_LANES-1:0] pend_sel;
  logic bind_load_q;
  logic tt_load_q;
  logic [NUM_LANES-1:0] lane_load;
  logic [NUM_LANES-1:0][1:0] load_row_valid;
  logic [NUM_LANES-1:0][1:0][ROW_BITS-1:0] load_row;
  logic [NUM_LANES-1:0] lane_seeded_q;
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

  logic tt_start_q;
  logic [4:0] tt_macro_q;
  logic tt_end_q;
  logic tt_due_q;
  logic tt_feed;
  logic [ALLOC_LAT-1:0] tt_flight_q;
  logic tt_busy;
  logic tt_result;
  logic hold_step;

  logic [NUM_LANES-1:0] alloc_sel;
  logic run_feed;
  logic alloc_in_valid;
  logic alloc_in_bound;
  logic [MACRO_IDX_W-1:0] alloc_in_macro;
  logic [COL_W-1:0] alloc_in_width;
  cmb_defect_t alloc_in_defect;
  logic alloc_in_fail;
  logic alloc_in_overflow;
  logic alloc_in_unrepairable;
  logic [STORE-1:0] alloc_in_entry_valid;
  logic [STORE-1:0][ROW_BITS-1:0] alloc_in_entry_row;
  logic [STORE-1:0][COL_W-1:0] alloc_in_entry_col;
  logic [1:0] alloc_in_must_row_valid;
  logic [1:0][ROW_BITS-1:0] alloc_in_must_row;
  logic alloc_in_must_col_valid;
  logic [COL_W-1:0] alloc_in_must_col;
  logic [1:0] alloc_in_spare_bad;
  logic [1:0] alloc_in_spare_many;
  logic [1:0][COL_W-1:0] alloc_in_spare_col;
  cmb_remap_t alloc_in_remap;
  logic alloc_in_seeded;
  logic alloc_valid;
  logic alloc_seeded;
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
  logic [NM-1:0] ana_we_q;
  logic [NM-1:0] ana_seeded_q;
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
          if (!hold_step) begin
            step_q <= step_q + 1'b1;
            if (step_q == STEP_W'(STEP_LAST)) begin
              state_q <= BIRA_IDLE;
            end
          end
        end
        default: state_q <= BIRA_IDLE;
      endcase
    end
  end

  // a launch decided in the cycle before a pass ended is let through, because its own allocation
  // comes long after the pass's one
  assign busy_o = (state_q != BIRA_IDLE) || (tt_busy && !run_start_i);

  // transparent pass binding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_start_q <= 1'b0;
      tt_load_q  <= 1'b0;
      tt_macro_q <= '0;
    end else begin
      tt_start_q <= tt_pass_start_i;
      tt_load_q  <= tt_start_q;
      if (tt_pass_start_i) begin
        tt_macro_q <= tt_macro_i;
      end
    end
  end

  // transparent pass end
  // the last record of a pass arrives with the end pulse and is in the lane two cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_end_q    <= 1'b0;
      tt_due_q    <= 1'b0;
      tt_flight_q <= '0;
    end else begin
      tt_end_q    <= tt_pass_end_i && lane_bound_q[TT_LANE];
      tt_due_q    <= tt_end_q;
      tt_flight_q <= {tt_flight_q[ALLOC_LAT-2:0], tt_feed};
    end
  end

  assign tt_feed   = tt_due_q && lane_fail[TT_LANE];
  assign tt_busy   = tt_end_q || tt_due_q || (|tt_flight_q);
  assign tt_result = tt_flight_q[ALLOC_LAT-1];

  // lane binding in macro order
  // the mask is registered before the count to keep the port off the path, so records are taken
  // from the second cycle after the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_pending_q <= 1'b0;
      bind_load_q    <= 1'b0;
      mask_q         <= '0;
    end else begin
      bind_pending_q <= start;
      bind_load_q    <= bind_pending_q;
      if (start) begin
        mask_q <= run_mask_i;
      end
    end
  end

  always_comb begin
    logic [RUN_LANES:0] token;
    token    = '0;
    token[0] = 1'b1;
    bind_sel = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      for (int unsigned l = 0; l < RUN_LANES; l++) begin
        bind_sel[l][m] = mask_q[m] && token[l];
      end
      if (mask_q[m]) begin
        token = {token[RUN_LANES-1:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_q <= '0;
    end else begin
      for (int unsigned l = 0; l < RUN_LANES; l++) begin
        if (start) begin
          bind_q[l] <= '0;
        end else if (bind_pending_q) begin
          bind_q[l] <= bind_sel[l];
        end
      end
      if (tt_start_q) begin
        for (int unsigned m = 0; m < NM; m++) begin
          bind_q[TT_LANE][m] <= (32'(tt_macro_q) == m);
        end
      end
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

  // record, repair state and pending repair of each lane's macro
  always_comb begin
    rec_sel   = '0;
    remap_sel = '0;
    pend_sel  = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (bind_q[l][m]) begin
          remap_sel[l] = remap_sel[l] | remap_i[m];
          pend_sel[l]  = pend_sel[l] | pend_i[m];
          if (l < RUN_LANES) begin
            rec_sel[l] = rec_sel[l] | rec_i[m];
          end
        end
      end
    end
    rec_sel[TT_LANE] = tt_rec_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < RUN_LANES; l++) begin
        rec_valid_q[l] <= (state_q == BIRA_RUN) && rec_sel[l].valid && rec_sel[l].fail;
      end
      rec_valid_q[TT_LANE] <= lane_bound_q[TT_LANE] && tt_rec_i.valid && tt_rec_i.fail;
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

  // pending repair as must-repair lines, loaded in the cycle after the binding
  // Rows are packed from line 0 and a second row equal to the first is left out, as the lane
  // keeps its lines.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      lane_load[l]      = (l == TT_LANE) ? tt_load_q : bind_load_q;
      load_row_valid[l] = '0;
      load_row[l]       = '0;
      if (pend_sel[l].row0_valid) begin
        load_row_valid[l][0] = 1'b1;
        load_row[l][0]       = ROW_BITS'(pend_sel[l].row0);
        if (pend_sel[l].row1_valid && pend_sel[l].row1 != pend_sel[l].row0) begin
          load_row_valid[l][1] = 1'b1;
          load_row[l][1]       = ROW_BITS'(pend_sel[l].row1);
        end
      end else if (pend_sel[l].row1_valid) begin
        load_row_valid[l][0] = 1'b1;
        load_row[l][0]       = ROW_BITS'(pend_sel[l].row1);
      end
    end
  end

  // lanes loaded with pending lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_seeded_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if ((l == TT_LANE) ? tt_start_q : start) begin
          lane_seeded_q[l] <= 1'b0;
        end else if (lane_load[l]) begin
          lane_seeded_q[l] <= (|load_row_valid[l]) || pend_sel[l].col_valid;
        end
      end
    end
  end

  // lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    cmb_bira_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          ((l == TT_LANE) ? tt_start_q : start),
        .load_i           (lane_load[l]),
        .load_row_valid_i (load_row_valid[l]),
        .load_row_i       (load_row[l]),
        .load_col_valid_i (pend_sel[l].col_valid),
        .load_col_i       (pend_sel[l].col),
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

  // allocation, one run lane a cycle
  // a due pass takes the allocator first and holds the run's step for a cycle, because its lane is
  // cleared by the next pass
  assign hold_step = tt_feed && (32'(step_q) < RUN_LANES);

  always_comb begin
    alloc_sel = '0;
    if (tt_feed) begin
      alloc_sel[TT_LANE] = 1'b1;
    end else if (state_q == BIRA_ALLOC) begin
      for (int unsigned l = 0; l < RUN_LANES; l++) begin
        alloc_sel[l] = 32'(step_q) == l;
      end
    end
  end

  always_comb begin
    alloc_in_bound          = 1'b0;
    alloc_in_macro          = '0;
    alloc_in_fail           = 1'b0;
    alloc_in_overflow       = 1'b0;
    alloc_in_unrepairable   = 1'b0;
    alloc_in_entry_valid    = '0;
    alloc_in_entry_row      = '0;
    alloc_in_entry_col      = '0;
    alloc_in_must_row_valid = '0;
    alloc_in_must_row       = '0;
    alloc_in_must_col_valid = 1'b0;
    alloc_in_must_col       = '0;
    alloc_in_spare_bad      = '0;
    alloc_in_spare_many     = '0;
    alloc_in_spare_col      = '0;
    alloc_in_remap          = '0;
    alloc_in_seeded         = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (alloc_sel[l]) begin
        alloc_in_bound          = alloc_in_bound | lane_bound_q[l];
        alloc_in_macro          = alloc_in_macro | lane_macro_q[l];
        alloc_in_fail           = alloc_in_fail | lane_fail[l];
        alloc_in_overflow       = alloc_in_overflow | lane_overflow[l];
        alloc_in_unrepairable   = alloc_in_unrepairable | lane_unrepairable[l];
        alloc_in_entry_valid    = alloc_in_entry_valid | lane_entry_valid[l];
        alloc_in_entry_row      = alloc_in_entry_row | lane_entry_row[l];
        alloc_in_entry_col      = alloc_in_entry_col | lane_entry_col[l];
        alloc_in_must_row_valid = alloc_in_must_row_valid | lane_must_row_valid[l];
        alloc_in_must_row       = alloc_in_must_row | lane_must_row[l];
        alloc_in_must_col_valid = alloc_in_must_col_valid | lane_must_col_valid[l];
        alloc_in_must_col       = alloc_in_must_col | lane_must_col[l];
        alloc_in_spare_bad      = alloc_in_spare_bad | lane_spare_bad[l];
        alloc_in_spare_many     = alloc_in_spare_many | lane_spare_many[l];
        alloc_in_spare_col      = alloc_in_spare_col | lane_spare_col[l];
        alloc_in_remap          = alloc_in_remap | lane_remap_q[l];
        alloc_in_seeded         = alloc_in_seeded | lane_seeded_q[l];
      end
    end
  end

  assign run_feed = (state_q == BIRA_ALLOC) && !tt_feed && (32'(step_q) < RUN_LANES) &&
      alloc_in_bound;
  assign alloc_in_valid = run_feed || tt_feed;

  always_comb begin
    alloc_in_width  = '0;
    alloc_in_defect = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (alloc_sel[l] && bind_q[l][m]) begin
          alloc_in_width  = alloc_in_width | WIDTHS[m];
          alloc_in_defect = alloc_in_defect | defect_q[m];
        end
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
      .fail_i          (alloc_in_fail),
      .overflow_i      (alloc_in_overflow),
      .unrepairable_i  (alloc_in_unrepairable),
      .entry_valid_i   (alloc_in_entry_valid),
      .entry_row_i     (alloc_in_entry_row),
      .entry_col_i     (alloc_in_entry_col),
      .must_row_valid_i(alloc_in_must_row_valid),
      .must_row_i      (alloc_in_must_row),
      .must_col_valid_i(alloc_in_must_col_valid),
      .must_col_i      (alloc_in_must_col),
      .spare_bad_i     (alloc_in_spare_bad),
      .spare_many_i    (alloc_in_spare_many),
      .spare_col_i     (alloc_in_spare_col),
      .remap_i         (alloc_in_remap),
      .defect_i        (alloc_in_defect),
      .seeded_i        (alloc_in_seeded),
      .valid_o         (alloc_valid),
      .macro_o         (alloc_macro),
      .ana_o           (alloc_ana),
      .proposal_o      (alloc_proposal),
      .defect_o        (alloc_defect),
      .seeded_o        (alloc_seeded)
  );

  // per-macro results and spare defects
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ana_q        <= '0;
      ana_we_q     <= '0;
      ana_seeded_q <= '0;
      proposal_q   <= '0;
      defect_q     <= '0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        ana_we_q[m]     <= alloc_valid && (32'(alloc_macro) == m);
        ana_seeded_q[m] <= alloc_valid && alloc_seeded && (32'(alloc_macro) == m);
        if (start && run_mask_i[m]) begin
          ana_q[m]      <= '0;
          proposal_q[m] <= '0;
        end
        if (alloc_valid && (32'(alloc_macro) == m)) begin
          ana_q[m]      <= alloc_ana;
          proposal_q[m] <= clean_fields(alloc_proposal);
        end

        // spare defects are taken from analyzed runs only
        if (alloc_valid && !tt_result && (32'(alloc_macro) == m)) begin
          defect_q[m] <= alloc_defect;
        end
        if (defect_we_i && (32'(defect_macro_i) == m)) begin
          defect_q[m] <= defect_i;
        end
      end
    end
  end

  assign ana_o        = ana_q;
  assign ana_we_o     = ana_we_q;
  assign ana_seeded_o = ana_seeded_q;
  assign proposal_o   = proposal_q;
  assign defect_o     = defect_q;

  // record fields the analysis does not use
  logic unused_rec;
  always_comb begin
    unused_rec = 1'b0;
    for (int unsigned m = 0; m < NM; m++) begin
      unused_rec = unused_rec ^ (^rec_i[m].elem) ^ (^rec_i[m].opi) ^ (^(rec_i[m].row >> ROW_BITS));
    end
    unused_rec = unused_rec ^ (^tt_rec_i.elem) ^ (^tt_rec_i.opi) ^ (^(tt_rec_i.row >> ROW_BITS));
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
  assert property (start |-> $countones(run_mask_i) <= RUN_LANES);

  a_aborted_with_done :
  assert property (run_aborted_i |-> run_done_i);

  a_result_while_busy :
  assert property (alloc_valid |-> state_q == BIRA_ALLOC || tt_result);

  // the transparent lane can be bound to the next pass before its result is out
  logic [NM-1:0] bound_macros;
  always_comb begin
    bound_macros = '0;
    for (int unsigned l = 0; l < RUN_LANES; l++) begin
      bound_macros = bound_macros | bind_q[l];
    end
  end

  a_result_bound_macro :
  assert property (alloc_valid && !tt_result |-> 32'(alloc_macro) < NM &&
      |(bound_macros & (NM'(1) << alloc_macro)));

  a_pass_result_macro :
  assert property (tt_feed |-> ##ALLOC_LAT 32'(alloc_macro) == $past(
      32'(lane_macro_q[TT_LANE]), ALLOC_LAT
  ));

  a_result_before_idle :
  assert property (state_q == BIRA_ALLOC && step_q == STEP_W'(STEP_LAST) |-> alloc_valid ||
      !lane_bound_q[RUN_LANES-1]);

  // passes can hold the step, at most once every few cycles
  int unsigned alloc_cycles;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_cycles <= 0;
    end else begin
      alloc_cycles <= (state_q == BIRA_ALLOC) ? alloc_cycles + 1 : 0;
    end
  end

  a_busy_bounded :
  assert property (alloc_cycles <= 2 * (STEP_LAST + 1));

  a_one_feed :
  assert property (!(tt_feed && run_feed));

  a_pass_result :
  assert property (tt_result |-> alloc_valid);

  a_one_write :
  assert property ($onehot0(ana_we_o));

  a_seeded_with_write :
  assert property ((ana_seeded_o & ~ana_we_o) == '0);

  for (genvar m = 0; m < NM; m++) begin : g_macro_checks
    a_write_has_verdict :
    assert property (ana_we_o[m] |-> ana_o[m].verdict != VERDICT_NONE);
  end

  a_pass_macro_history :
  assert property (tt_pass_start_i |-> 32'(tt_macro_i) < CFG.num_hist);

  a_no_clear_before_feed :
  assert property (tt_start_q |-> !tt_end_q);

  a_no_pass_record_at_start :
  assert property (tt_start_q |-> !(tt_rec_i.valid && tt_rec_i.fail));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_checks
    a_bind_onehot :
    assert property ($onehot0(bind_q[l]));

    if (l > 0 && l < RUN_LANES) begin : g_packed
      a_lanes_packed :
      assert property (lane_bound_q[l] |-> lane_bound_q[l-1]);
    end
  end
`endif

endmodule
