module cmb_repair_flow #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG),
    localparam int unsigned IDX_W = (NM > 1) ? $clog2(NM) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [NM-1:0] pending_i,
    input logic [NM-1:0] recheck_i,
    input cmb_pkg::cmb_remap_t [NM-1:0] pending_repair_i,
    input cmb_pkg::cmb_remap_t [NM-1:0] remap_i,
    input logic [NM-1:0] window_i,
    input cmb_pkg::cmb_ana_t [NM-1:0] ana_i,
    input logic [NM-1:0] ana_we_i,
    input cmb_pkg::cmb_defect_t [NM-1:0] defect_i,
    input cmb_pkg::cmb_fail_rec_t [NM-1:0] rec_i,
    output logic busy_o,
    output logic [IDX_W-1:0] macro_o,
    output logic take_o,
    output logic drop_o,
    output logic apply_o,
    output logic [NM-1:0] unrepairable_o,
    output logic repaired_o,
    output logic defect_we_o,
    output logic [cmb_pkg::MACRO_IDX_W-1:0] defect_macro_o,
    output cmb_pkg::cmb_defect_t defect_o,
    output logic run_req_o,
    output cmb_pkg::cmb_run_req_t run_o,
    output logic [cmb_pkg::MAX_PWIDTH-1:0] run_cmp_mask_o,
    input logic run_ack_i,
    input logic run_done_i
);

  import cmb_pkg::*;

  // the first run of a marked repair counts as one of these, so a repair never takes more than
  // six runs
  localparam int unsigned MAX_REANALYSES = 2;
  localparam int unsigned VERDICT_BOUND = 64;

  typedef enum logic [3:0] {
    FLOW_IDLE,
    FLOW_START,
    FLOW_PLAN,
    FLOW_NEXT,
    FLOW_REQ,
    FLOW_RUN,
    FLOW_DRAIN,
    FLOW_VERDICT,
    FLOW_SPARE_END,
    FLOW_APPLY,
    FLOW_UNREP
  } flow_state_e;

  typedef enum logic [1:0] {
    STEP_ROWS,
    STEP_COLUMN,
    STEP_REANALYSIS,
    STEP_RETEST
  } step_e;

  typedef struct packed {
    logic col;
    logic row1;
    logic row0;
  } spares_t;

  typedef logic [NM-1:0][ROW_W-1:0] depth_table_t;
  typedef logic [NM-1:0][COL_W-1:0] width_table_t;

  function automatic depth_table_t depth_table();
    depth_table_t table_out;
    for (int unsigned m = 0; m < NM; m++) begin
      table_out[m] = ROW_W'(macro_depth(CFG, m));
    end
    return table_out;
  endfunction

  function automatic width_table_t width_table();
    width_table_t table_out;
    for (int unsigned m = 0; m < NM; m++) begin
      table_out[m] = COL_W'(macro_width(CFG, m));
    end
    return table_out;
  endfunction

  localparam depth_table_t DEPTHS = depth_table();
  localparam width_table_t WIDTHS = width_table();

  // spares that a pending repair takes beyond the repair state
  function automatic spares_t used_spares(cmb_remap_t pending, cmb_remap_t current);
    spares_t used;
    used.row0 = pending.row0_valid && !(current.row0_valid && current.row0 == pending.row0);
    used.row1 = pending.row1_valid && !(current.row1_valid && current.row1 == pending.row1);
    used.col  = pending.col_valid && !(current.col_valid && current.col == pending.col);
    return used;
  endfunction

  flow_state_e state_q;
  step_e step_q;
  logic [IDX_W-1:0] macro_q;
  logic [ROW_W-1:0] depth_q;
  logic [COL_W-1:0] width_q;
  logic [1:0] reanalyses_q;
  logic second_round_q;
  logic need_rows_q;
  logic need_col_q;
  logic found_q;
  spares_t [NM-1:0] tested_q;
  cmb_run_req_t run_q;
  logic [MAX_PWIDTH-1:0] cmp_mask_q;
  logic defect_we_q;

  logic [NM-1:0] candidates;
  logic pick_valid_q;
  logic [IDX_W-1:0] pick_idx_q;
  logic pick_ready;
  logic [ROW_W-1:0] pick_depth;
  logic [COL_W-1:0] pick_width;
  logic start;

  cmb_remap_t cur_pending;
  cmb_remap_t cur_remap;
  spares_t cur_used;
  logic cur_ana_we;
  cmb_verdict_e cur_verdict;
  logic cur_is_pending;
  logic cur_recheck;
  spares_t cur_tested;
  cmb_fail_rec_t cur_rec;
  cmb_defect_t cur_defect;
  logic physical_step;

  cmb_defect_t defect_cur_q;
  cmb_fail_rec_t rec_sel_q;
  logic rec_live_q;
  cmb_defect_t work_q;
  cmb_defect_t merged;
  logic found;

  // pick, lowest index first
  always_comb begin
    candidates = pending_i & window_i;
    if (!enable_i || state_q != FLOW_IDLE) begin
      candidates = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_idx_q   <= '0;
    end else begin
      pick_valid_q <= candidates != '0;
      pick_idx_q   <= '0;
      for (int m = int'(NM) - 1; m >= 0; m--) begin
        if (candidates[m]) begin
          pick_idx_q <= IDX_W'(m);
        end
      end
    end
  end

  // selects as and-or trees, since the index range is wider than the macro count
  always_comb begin
    pick_ready     = 1'b0;
    pick_depth     = '0;
    pick_width     = '0;
    cur_pending    = '0;
    cur_remap      = '0;
    cur_ana_we     = 1'b0;
    cur_verdict    = VERDICT_NONE;
    cur_is_pending = 1'b0;
    cur_recheck    = 1'b0;
    cur_tested     = '0;
    cur_rec        = '0;
    cur_defect     = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (32'(pick_idx_q) == m) begin
        pick_ready = pending_i[m] && window_i[m];
        pick_depth = DEPTHS[m];
        pick_width = WIDTHS[m];
      end
      if (32'(macro_q) == m) begin
        cur_pending    = pending_repair_i[m];
        cur_remap      = remap_i[m];
        cur_ana_we     = ana_we_i[m];
        cur_verdict    = ana_i[m].verdict;
        cur_is_pending = pending_i[m];
        cur_recheck    = recheck_i[m];
        cur_tested     = tested_q[m];
        cur_rec        = rec_i[m];
        cur_defect     = defect_i[m];
      end
    end
  end

  // the pick is a cycle old, so the pending bit and the window are checked again
  assign start = (state_q == FLOW_IDLE) && pick_valid_q && pick_ready;

  // macro under repair
  assign cur_used      = used_spares(cur_pending, cur_remap);
  assign physical_step = (step_q == STEP_ROWS) || (step_q == STEP_COLUMN);

  // run of a step
  function automatic cmb_run_req_t step_run(step_e step, logic [IDX_W-1:0] macro,
                                            logic [ROW_W-1:0] depth);
    cmb_run_req_t run;
    run         = '0;
    run.mask    = MAX_MACROS'(1) << macro;
    run.builtin = 1'b1;
    unique case (step)
      STEP_ROWS: begin
        run.phys    = 1'b1;
        run.addr_lo = depth;
        run.addr_hi = depth + ROW_W'(1);
      end
      STEP_COLUMN: begin
        run.phys    = 1'b1;
        run.addr_hi = depth + ROW_W'(1);
      end
      default: begin
        run.addr_hi = depth - ROW_W'(1);
      end
    endcase
    return run;
  endfunction

  function automatic logic [MAX_PWIDTH-1:0] step_cmp_mask(step_e step, logic [COL_W-1:0] width);
    if (step == STEP_COLUMN) begin
      return ~(MAX_PWIDTH'(1) << width);
    end
    return '0;
  endfunction

  // step sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= FLOW_IDLE;
      step_q         <= STEP_ROWS;
      macro_q        <= '0;
      depth_q        <= '0;
      width_q        <= '0;
      reanalyses_q   <= '0;
      second_round_q <= 1'b0;
      need_rows_q    <= 1'b0;
      need_col_q     <= 1'b0;
      tested_q       <= '0;
      run_q          <= '0;
      cmp_mask_q     <= '0;
    end else begin
      unique case (state_q)
        FLOW_IDLE: begin
          if (start) begin
            state_q        <= FLOW_START;
            macro_q        <= pick_idx_q;
            depth_q        <= pick_depth;
            width_q        <= pick_width;
            reanalyses_q   <= '0;
            second_round_q <= 1'b0;
          end
        end

        // a verdict in the cycle of the pick may have dropped the repair or marked it
        FLOW_START: begin
          if (!cur_is_pending) begin
            state_q <= FLOW_IDLE;
          end else if (cur_recheck) begin
            state_q      <= FLOW_REQ;
            step_q       <= STEP_REANALYSIS;
            reanalyses_q <= 2'd1;
            run_q        <= step_run(STEP_REANALYSIS, macro_q, depth_q);
            cmp_mask_q   <= step_cmp_mask(STEP_REANALYSIS, width_q);
          end else begin
            state_q <= FLOW_PLAN;
          end
        end

        FLOW_PLAN: begin
          state_q     <= FLOW_NEXT;
          need_rows_q <= (cur_used.row0 && !cur_tested.row0) || (cur_used.row1 && !cur_tested.row1);
          need_col_q  <= cur_used.col && !cur_tested.col;
        end

        FLOW_NEXT: begin
          if (need_rows_q) begin
            state_q     <= FLOW_REQ;
            step_q      <= STEP_ROWS;
            need_rows_q <= 1'b0;
            run_q       <= step_run(STEP_ROWS, macro_q, depth_q);
            cmp_mask_q  <= step_cmp_mask(STEP_ROWS, width_q);
          end else if (need_col_q) begin
            state_q    <= FLOW_REQ;
            step_q     <= STEP_COLUMN;
            need_col_q <= 1'b0;
            run_q      <= step_run(STEP_COLUMN, macro_q, depth_q);
            cmp_mask_q <= step_cmp_mask(STEP_COLUMN, width_q);
          end else begin
            state_q <= FLOW_SPARE_END;
          end
        end

        FLOW_REQ: begin
          if (run_ack_i) begin
            state_q <= FLOW_RUN;
          end
        end

        FLOW_RUN: begin
          if (run_done_i) begin
            state_q <= physical_step ? FLOW_DRAIN : FLOW_VERDICT;
          end
        end

        // a record in the cycle of the engine's done still passes the record register
        FLOW_DRAIN: begin
          state_q <= FLOW_NEXT;
          if (step_q == STEP_ROWS) begin
            tested_q[macro_q].row0 <= 1'b1;
            tested_q[macro_q].row1 <= 1'b1;
          end else begin
            tested_q[macro_q].col <= 1'b1;
          end
        end

        FLOW_SPARE_END: begin
          if (!found_q) begin
            state_q <= FLOW_APPLY;
          end else if (32'(reanalyses_q) == MAX_REANALYSES) begin
            state_q <= FLOW_UNREP;
          end else begin
            state_q      <= FLOW_REQ;
            step_q       <= STEP_REANALYSIS;
            reanalyses_q <= reanalyses_q + 1'b1;
            run_q        <= step_run(STEP_REANALYSIS, macro_q, depth_q);
            cmp_mask_q   <= step_cmp_mask(STEP_REANALYSIS, width_q);
          end
        end

        FLOW_APPLY: begin
          state_q    <= FLOW_REQ;
          step_q     <= STEP_RETEST;
          run_q      <= step_run(STEP_RETEST, macro_q, depth_q);
          cmp_mask_q <= step_cmp_mask(STEP_RETEST, width_q);
        end

        FLOW_VERDICT: begin
          if (cur_ana_we) begin
            if (step_q == STEP_REANALYSIS) begin
              unique case (cur_verdict)
                VERDICT_REPAIR: state_q <= FLOW_PLAN;
                VERDICT_CLEAN:  state_q <= FLOW_IDLE;
                default:        state_q <= FLOW_UNREP;
              endcase
            end else begin
              if (cur_verdict == VERDICT_CLEAN) begin
                state_q <= FLOW_IDLE;
              end else if (cur_verdict == VERDICT_REPAIR && !second_round_q) begin
                state_q        <= FLOW_PLAN;
                second_round_q <= 1'b1;
              end else begin
                state_q <= FLOW_UNREP;
              end
            end
          end
        end

        // the defect write of a last spare test lands while the flow still owns the macro
        FLOW_UNREP: begin
          state_q <= FLOW_IDLE;
        end

        default: begin
          state_q <= FLOW_IDLE;
        end
      endcase
    end
  end

  // commands to the repair state
  logic verdict_in;

  assign verdict_in = (state_q == FLOW_VERDICT) && cur_ana_we;
  assign busy_o = state_q != FLOW_IDLE;
  assign macro_o = macro_q;
  assign take_o = verdict_in && cur_verdict == VERDICT_REPAIR &&
      (step_q == STEP_REANALYSIS || !second_round_q);
  assign drop_o = verdict_in && cur_verdict == VERDICT_CLEAN && step_q == STEP_REANALYSIS;
  assign repaired_o = verdict_in && cur_verdict == VERDICT_CLEAN && step_q == STEP_RETEST;
  assign apply_o = state_q == FLOW_APPLY;

  // An unrepairable verdict is passed on in the cycle of its ANA word, so that the fence follows
  // the word of a repair run by the same two cycles as that of any other run. It is decoded per
  // macro to keep the verdict off the macro select.
  logic spare_unrepairable;
  logic repair_fails;

  assign spare_unrepairable = (state_q == FLOW_SPARE_END) && found_q &&
      32'(reanalyses_q) == MAX_REANALYSES;
  assign repair_fails = (step_q == STEP_RETEST) && second_round_q;

  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      unrepairable_o[m] = (32'(macro_q) == m) && (spare_unrepairable ||
          ((state_q == FLOW_VERDICT) && ana_we_i[m] &&
          (ana_i[m].verdict == VERDICT_UNREPAIRABLE ||
          (ana_i[m].verdict == VERDICT_REPAIR && repair_fails))));
    end
  end

  assign run_req_o      = state_q == FLOW_REQ;
  assign run_o          = run_q;
  assign run_cmp_mask_o = cmp_mask_q;

  // record of the macro under test
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_sel_q    <= '0;
      rec_live_q   <= 1'b0;
      defect_cur_q <= '0;
    end else begin
      rec_sel_q    <= cur_rec;
      rec_live_q   <= physical_step && (state_q == FLOW_RUN || state_q == FLOW_DRAIN);
      defect_cur_q <= cur_defect;
    end
  end

  // new bad cells merged into a copy of the defect record
  always_comb begin
    logic                  spare;
    logic [FUSE_ROW_W-1:0] row;
    logic                  known;
    merged = work_q;
    found  = 1'b0;
    spare  = rec_sel_q.row != depth_q;
    row    = FUSE_ROW_W'(rec_sel_q.row);
    known  = work_q.col_many || (work_q.col_bad[0] && work_q.col_row[0] == row) ||
        (work_q.col_bad[1] && work_q.col_row[1] == row);
    if (rec_live_q && rec_sel_q.fail) begin
      if (rec_sel_q.row >= depth_q) begin
        if (!work_q.row_bad[spare]) begin
          merged.row_bad[spare]  = 1'b1;
          merged.row_col[spare]  = rec_sel_q.col;
          merged.row_many[spare] = rec_sel_q.multi;
          found                  = 1'b1;
        end else if (!work_q.row_many[spare] &&
                     (rec_sel_q.multi || rec_sel_q.col != work_q.row_col[spare])) begin
          merged.row_many[spare] = 1'b1;
          found                  = 1'b1;
        end
      end else if (step_q == STEP_COLUMN && !known) begin
        found = 1'b1;
        if (!work_q.col_bad[0]) begin
          merged.col_bad[0] = 1'b1;
          merged.col_row[0] = row;
        end else if (!work_q.col_bad[1]) begin
          merged.col_bad[1] = 1'b1;
          merged.col_row[1] = row;
        end else begin
          merged.col_many = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q      <= '0;
      found_q     <= 1'b0;
      defect_we_q <= 1'b0;
    end else begin
      defect_we_q <= (state_q == FLOW_SPARE_END) && found_q;
      if (state_q == FLOW_PLAN) begin
        work_q  <= defect_cur_q;
        found_q <= 1'b0;
      end else begin
        work_q  <= merged;
        found_q <= found_q || found;
      end
    end
  end

  assign defect_we_o = defect_we_q;
  assign defect_o = work_q;
  always_comb begin
    defect_macro_o = '0;
    defect_macro_o[IDX_W-1:0] = macro_q;
  end

  // record and result fields the flow does not use
  logic unused_fields;
  always_comb begin
    unused_fields = rec_sel_q.valid ^ (^rec_sel_q.elem) ^ (^rec_sel_q.opi);
    for (int unsigned m = 0; m < NM; m++) begin
      unused_fields = unused_fields ^ ana_i[m].overflow ^ (^ana_i[m].new_spares);
    end
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  int unsigned verdict_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_wait_q <= 0;
    end else if (state_q == FLOW_VERDICT && !cur_ana_we) begin
      verdict_wait_q <= verdict_wait_q + 1;
    end else begin
      verdict_wait_q <= 0;
    end
  end

  a_verdict_in_time :
  assert property (verdict_wait_q <= VERDICT_BOUND);

  localparam int unsigned MAX_RUNS = 6;
  int unsigned runs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      runs_q <= 0;
    end else if (state_q == FLOW_IDLE) begin
      runs_q <= 0;
    end else if (run_req_o && run_ack_i) begin
      runs_q <= runs_q + 1;
    end
  end

  a_runs_bounded :
  assert property (runs_q <= MAX_RUNS);

  a_req_held :
  assert property (run_req_o && !run_ack_i |=> run_req_o && $stable(run_o) && $stable(
      run_cmp_mask_o
  ));

  a_ack_only_when_requested :
  assert property (run_ack_i |-> run_req_o);

  a_one_command :
  assert property ($onehot0({take_o, drop_o, repaired_o, apply_o, |unrepairable_o}));

  a_unrepairable_ends :
  assert property (|unrepairable_o |=> state_q == FLOW_UNREP);

  a_unrepairable_of_macro :
  assert property ($onehot0(unrepairable_o) && (unrepairable_o & ~(NM'(1) << macro_q)) == '0);

  a_run_of_macro :
  assert property (run_req_o |-> run_o.mask == MAX_MACROS'(1) << macro_q);

  a_run_shape :
  assert property (run_req_o |-> run_o.builtin && !run_o.software && !run_o.stop_on_fail &&
                   run_o.phys == physical_step);

  a_macro_stable :
  assert property (busy_o |=> $stable(macro_q));

  a_macro_in_range :
  assert property (busy_o |-> 32'(macro_q) < NM);

  a_reanalyses_bounded :
  assert property (32'(reanalyses_q) <= MAX_REANALYSES);

  a_records_in_range :
  assert property (rec_live_q && rec_sel_q.fail |-> 32'(rec_sel_q.row) < 32'(depth_q) + 2);

  a_column_run_bit :
  assert property (rec_live_q && rec_sel_q.fail && step_q == STEP_COLUMN |->
                   rec_sel_q.col == width_q && !rec_sel_q.multi);
`endif

endmodule
