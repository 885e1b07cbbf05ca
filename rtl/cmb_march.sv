module cmb_march #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG)
) (
    input  logic                                                 clk_i,
    // disable iff in the assertions reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // program store
    input  logic                                                 prog_we_i,
    input  logic                   [                        3:0] prog_idx_i,
    input  cmb_pkg::cmb_elem_t                                   prog_wdata_i,
    output cmb_pkg::cmb_elem_t     [                       15:0] prog_o,
    // run control
    input  logic                                                 start_i,
    input  cmb_pkg::cmb_run_req_t                                run_i,
    input  logic                   [    cmb_pkg::MAX_PWIDTH-1:0] cmp_mask_i,
    input  logic                                                 abort_i,
    output logic                                                 busy_o,
    output logic                                                 done_o,
    output logic                                                 fail_o,
    output logic                                                 stopped_o,
    output logic                                                 aborted_o,
    output logic                                                 software_o,
    output logic                   [cmb_pkg::RUN_FAIL_CNT_W-1:0] run_fails_o,
    output cmb_pkg::cmb_capture_t                                capture_o,
    // collars
    output cmb_pkg::cmb_op_t       [                     NM-1:0] op_o,
    output logic                   [    cmb_pkg::MAX_PWIDTH-1:0] cmp_mask_o,
    output logic                   [                     NM-1:0] clr_o,
    output logic                   [                     NM-1:0] cap_load_o,
    output logic                   [                     NM-1:0] march_mode_o,
    input  cmb_pkg::cmb_fail_rec_t [                     NM-1:0] rec_i,
    input  cmb_pkg::cmb_cap_data_t [                     NM-1:0] cap_i
);

  import cmb_pkg::*;

  localparam int unsigned SPAN_W = ROW_W + 1;
  localparam int unsigned TREE_STAGES = 2;
  // last op in the sequencer to the capture register holding its fail
  localparam int unsigned TAIL = TREE_STAGES + REC_LAT + CAP_LAT + 2;
  localparam int unsigned DRAIN_W = $clog2(TAIL + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_ISSUE,
    ST_DRAIN
  } state_e;

  function automatic cmb_elem_t [15:0] builtin_table();
    cmb_elem_t [15:0] table_out;
    table_out = '0;
    for (int unsigned i = 0; i < MARCH_CM_LEN; i++) begin
      table_out[i] = MARCH_CM[i];
    end
    return table_out;
  endfunction

  function automatic logic [NM-1:0][SPAN_W-1:0] depth_table();
    logic [NM-1:0][SPAN_W-1:0] table_out;
    for (int unsigned m = 0; m < NM; m++) begin
      table_out[m] = SPAN_W'(macro_depth(CFG, m));
    end
    return table_out;
  endfunction

  localparam cmb_elem_t [15:0] BUILTIN = builtin_table();
  localparam logic [NM-1:0][SPAN_W-1:0] DEPTH = depth_table();

  state_e                     state_q;
  logic                       busy_q;
  logic                       done_q;
  logic      [   DRAIN_W-1:0] drain_q;
  logic                       accept;
  logic                       abort_now;

  cmb_elem_t [          15:0] prog_q;
  logic      [        NM-1:0] mask_q;
  logic                       software_q;
  logic                       builtin_q;
  logic                       stop_mode_q;
  logic      [    SKIP_W-1:0] skip_q;
  logic                       phys_q;
  logic      [     ROW_W-1:0] lo_q;
  logic      [     ROW_W-1:0] hi_limit_q;
  logic      [MAX_PWIDTH-1:0] cmp_mask_q;
  logic      [        NM-1:0] clr_q;
  logic      [        NM-1:0] march_mode_q;
  logic                       aborted_q;

  logic      [    SPAN_W-1:0] span;
  logic      [     ROW_W-1:0] hi;
  logic                       empty;
  cmb_elem_t [          15:0] source;
  logic                       seq_start;
  logic                       seq_active;
  logic                       halt;
  logic                       stop_halt;
  cmb_op_t                    seq_op;

  assign accept    = start_i && !busy_q;
  assign abort_now = abort_i && busy_q && !done_q;

  // program store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_q <= '0;
    end else if (prog_we_i) begin
      prog_q[prog_idx_i] <= prog_wdata_i;
    end
  end

  assign prog_o = prog_q;

  // run settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q      <= '0;
      software_q  <= 1'b0;
      builtin_q   <= 1'b0;
      stop_mode_q <= 1'b0;
      skip_q      <= '0;
      phys_q      <= 1'b0;
      lo_q        <= '0;
      hi_limit_q  <= '0;
      cmp_mask_q  <= '0;
    end else if (accept) begin
      mask_q      <= run_i.mask[NM-1:0];
      software_q  <= run_i.software;
      builtin_q   <= run_i.builtin || !run_i.software;
      stop_mode_q <= run_i.stop_on_fail && run_i.software;
      skip_q      <= run_i.skip;
      phys_q      <= run_i.phys;
      lo_q        <= run_i.addr_lo;
      hi_limit_q  <= run_i.addr_hi;
      cmp_mask_q  <= cmp_mask_i;
    end
  end

  // row range
  always_comb begin
    span = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (mask_q[m] && DEPTH[m] > span) begin
        span = DEPTH[m];
      end
    end
    if (phys_q) begin
      span = span + SPAN_W'(2);
    end
    hi    = ({1'b0, hi_limit_q} < span) ? hi_limit_q : ROW_W'(span - SPAN_W'(1));
    empty = span == '0 || lo_q > hi;
  end

  assign source = builtin_q ? BUILTIN : prog_q;

  // run state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      drain_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (done_q) begin
        busy_q <= 1'b0;
      end

      case (state_q)
        ST_IDLE: begin
          if (accept) begin
            state_q <= ST_SETUP;
            busy_q  <= 1'b1;
          end
        end
        ST_SETUP: begin
          state_q <= ST_ISSUE;
        end
        ST_ISSUE: begin
          if (!seq_active) begin
            state_q <= ST_DRAIN;
            // leaving issue, the last count and the done register take three of the cycles
            drain_q <= DRAIN_W'(TAIL - 3);
          end
        end
        ST_DRAIN: begin
          if (drain_q == '0) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end else begin
            drain_q <= drain_q - DRAIN_W'(1);
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign seq_start = state_q == ST_SETUP;
  assign halt      = abort_now || stop_halt;

  cmb_march_seq u_seq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .prog_i  (source),
      .start_i (seq_start),
      .empty_i (empty),
      .phys_i  (phys_q),
      .lo_i    (lo_q),
      .hi_i    (hi),
      .halt_i  (halt),
      .active_o(seq_active),
      .op_o    (seq_op)
  );

  cmb_march_tree #(
      .NM(NM)
  ) u_tree (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .op_i  (seq_op),
      .mask_i(mask_q),
      .op_o  (op_o)
  );

  cmb_march_order #(
      .NM(NM)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (seq_start),
      .software_i (software_q),
      .stop_mode_i(stop_mode_q),
      .skip_i     (skip_q),
      .active_i   (busy_q),
      .mask_i     (mask_q),
      .rec_i      (rec_i),
      .cap_i      (cap_i),
      .halt_o     (stop_halt),
      .cap_load_o (cap_load_o),
      .fail_o     (fail_o),
      .stopped_o  (stopped_o),
      .run_fails_o(run_fails_o),
      .capture_o  (capture_o)
  );

  // collar controls and software flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clr_q        <= '0;
      march_mode_q <= '0;
      aborted_q    <= 1'b0;
    end else begin
      clr_q <= accept ? run_i.mask[NM-1:0] : '0;
      if (accept) begin
        march_mode_q <= run_i.mask[NM-1:0];
      end else if (done_q) begin
        march_mode_q <= '0;
      end

      if (abort_now && software_q) begin
        aborted_q <= 1'b1;
      end else if (seq_start && software_q) begin
        aborted_q <= 1'b0;
      end
    end
  end

  assign busy_o       = busy_q;
  assign done_o       = done_q;
  assign aborted_o    = aborted_q;
  assign software_o   = software_q;
  assign cmp_mask_o   = cmp_mask_q;
  assign clr_o        = clr_q;
  assign march_mode_o = march_mode_q;

`ifndef SYNTHESIS
  // only the fields that the record returns are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rec_matches(cmb_op_t sent, cmb_fail_rec_t rec);
    return sent.valid && sent.addr == rec.row && sent.elem == rec.elem && sent.opi == rec.opi;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> busy_q ##1 !done_q && !busy_q)
  else $error("done is not a single pulse ending the run");

  a_busy_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !done_q |=> busy_q)
  else $error("busy fell without done");

  a_start_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> busy_q && state_q == ST_SETUP)
  else $error("start not taken");

  a_mode_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (march_mode_q & ~mask_q) == '0)
  else $error("march mode outside the run mask");

  a_clr_in_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (clr_q & ~march_mode_q) == '0)
  else $error("clear outside the run");

  a_issue_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_active |-> state_q == ST_ISSUE)
  else $error("op issued outside the issue state");

  for (genvar m = 0; m < NM; m++) begin : g_check
    a_op_mode :
    assert property (@(posedge clk_i) disable iff (!rst_ni) op_o[m].valid |-> march_mode_q[m])
    else $error("op sent outside march mode");

    a_rec_timing :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_i[m].valid && march_mode_q[m] |-> rec_matches(
        $past(op_o[m], REC_LAT), rec_i[m]
    ))
    else $error("record does not match the op sent REC_LAT cycles before");
  end
`endif

endmodule
