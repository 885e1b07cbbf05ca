module cmb_lbist_sched
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type run_req_t = cmb_lbist_run_req_t,
    parameter type result_t = cmb_lbist_result_t,
    parameter type regs_out_t = cmb_lbist_regs_out_t,
    localparam int unsigned NSEG = CFG.num_seg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lbist_post_en_i,

    // register file
    // the entry registers and the dump pop go to other units
    // verilator lint_off UNUSEDSIGNAL
    input  regs_out_t                                regs_i,
    // verilator lint_on UNUSEDSIGNAL
    output result_t                                  result_o,
    output logic                                     post_busy_o,
    output logic                                     post_done_evt_o,
    output logic                                     window_o,
    output logic                                     slice_busy_o,
    output logic                                     defer_inc_o,
    output logic                                     defer_evt_o,
    output logic                                     timeout_evt_o,
    output logic      [MAX_SEG-1:0][ENTRY_IDX_W-1:0] next_entry_o,

    // run control
    output run_req_t run_req_o,
    output logic     hold_release_o,
    input  logic     ctrl_busy_i,
    input  result_t  ctrl_result_i,
    input  logic     ctrl_result_last_i,
    input  logic     ctrl_run_end_i,

    // job scheduler
    output logic            qsc_req_o,
    input  logic            qsc_ack_i,
    input  logic [NSEG-1:0] seg_live_i,

    output logic logic_ready_o
);

  localparam int unsigned AGE_W = 16;

  typedef enum logic [2:0] {
    SCHED_BOOT,
    SCHED_NOPOST,
    SCHED_POST,
    SCHED_IDLE,
    SCHED_WAIT,
    SCHED_RUN
  } sched_state_e;

  sched_state_e state_q;
  logic logic_ready_q;

  // software run waiting for its window
  logic sw_pending_q;
  logic [SEG_IDX_W-1:0] sw_seg_q;
  logic [ENTRY_IDX_W-1:0] sw_entry_q;
  logic sw_from_regs_q;
  logic [AGE_W-1:0] sw_age_q;

  // run of the current window
  cmb_lbist_origin_e job_origin_q;
  logic [SEG_IDX_W-1:0] job_seg_q;
  logic [ENTRY_IDX_W-1:0] job_entry_q;
  logic job_from_regs_q;

  // request age, kept beside the quiesce unit to see its time-out in the expiring cycle
  logic [AGE_W-1:0] req_age_q;
  logic late_q;

  // slicing
  logic [23:0] slice_cnt_q;
  logic slice_due_q;
  logic [SEG_IDX_W-1:0] rot_q;
  logic [2:0] defer_run_q;
  logic [MAX_SEG-1:0][ENTRY_IDX_W-1:0] next_entry_q;

  run_req_t run_req_q;
  result_t held_result_q;
  logic ack_defer_q;

  logic qsc_go;
  logic qsc_cancel;
  logic qsc_done;
  logic qsc_free;
  logic qsc_granted;
  logic qsc_grant_evt;
  logic qsc_timeout_evt;
  logic qsc_stuck_evt;

  logic job_sw;
  logic waiting;
  logic ack_seen;
  logic expire;
  logic sw_waiting;
  logic sw_abort;
  logic sw_expire;
  logic pick_sw;
  logic pick_slice;
  logic [MAX_SEG-1:0] seg_free;
  logic [MAX_SEG-1:0] seg_live;
  logic seg_found;
  logic [SEG_IDX_W-1:0] seg_pick;
  logic window_unused;
  logic job_timeout;
  logic job_armed;
  logic expire_armed;
  logic sw_armed;
  logic sw_blocked;
  logic slice_count;
  logic slice_end;
  logic defer_slice;
  result_t job_result;
  result_t sw_result;
  logic held_free;

  function automatic logic [SEG_IDX_W-1:0] seg_wrap(logic [SEG_IDX_W:0] seg);
    return (32'(seg) >= NSEG) ? SEG_IDX_W'(32'(seg) - NSEG) : seg[SEG_IDX_W-1:0];
  endfunction

  // first enabled segment that is not live, in rotation from rot_q
  always_comb begin
    logic [SEG_IDX_W-1:0] seg;
    seg_free = '0;
    seg_free[NSEG-1:0] = regs_i.seg_en[NSEG-1:0] & ~seg_live_i;
    seg_found = 1'b0;
    seg_pick = rot_q;
    for (int k = int'(NSEG) - 1; k >= 0; k--) begin
      seg = seg_wrap({1'b0, rot_q} + (SEG_IDX_W + 1)'(k));
      if (seg_free[seg]) begin
        seg_found = 1'b1;
        seg_pick  = seg;
      end
    end
  end

  assign job_sw = (job_origin_q == ORIGIN_SW);
  assign waiting = (state_q == SCHED_WAIT);
  assign seg_live = MAX_SEG'(seg_live_i);

  // the quiesce unit expires its request in this cycle unless the acknowledge comes
  assign expire_armed = qsc_req_o && !qsc_granted && !late_q && regs_i.qsc_timeout != '0 &&
      req_age_q >= regs_i.qsc_timeout;
  assign expire = expire_armed && !qsc_ack_i;

  // an acknowledge in the expiring cycle is a grant
  assign ack_seen = waiting && qsc_ack_i;
  assign window_unused = job_sw ? seg_live[job_seg_q] : !seg_found;

  // a software run that is not granted a window in time ends deferred
  assign sw_waiting = sw_pending_q || (waiting && job_sw);
  assign sw_abort = regs_i.abort && sw_waiting;
  assign sw_armed = sw_waiting && regs_i.qsc_timeout != '0 && sw_age_q >= regs_i.qsc_timeout;
  assign sw_expire = sw_armed && !(ack_seen && job_sw);
  assign job_armed = waiting && expire_armed && !(job_sw && (regs_i.abort || sw_armed));
  assign job_timeout = job_armed && !qsc_ack_i;

  // a waiting software run goes before a due slice
  assign pick_sw = sw_pending_q && !regs_i.abort && !sw_expire;
  assign pick_slice = slice_due_q && !pick_sw;
  assign qsc_go = (state_q == SCHED_IDLE) && qsc_free && (pick_sw || pick_slice);
  assign qsc_cancel = waiting && ((job_sw && (regs_i.abort || sw_expire)) ||
                                  (ack_seen && window_unused));
  assign qsc_done = (state_q == SCHED_RUN) && ctrl_run_end_i;

  assign defer_slice = (ack_defer_q && job_origin_q == ORIGIN_SLICE) || (job_timeout && !job_sw);
  assign slice_end = defer_slice || (qsc_done && !job_sw);
  assign slice_count = logic_ready_q && regs_i.slice_period != '0 &&
      regs_i.seg_en[NSEG-1:0] != '0 && !slice_due_q &&
      !((waiting || state_q == SCHED_RUN) && !job_sw);

  // results decided here: a time-out of the window, an abort or a time-out of a waiting software run
  always_comb begin
    job_result           = '0;
    job_result.seg       = job_sw ? job_seg_q : rot_q;
    job_result.entry     = job_sw ? job_entry_q : next_entry_q[rot_q];
    job_result.from_regs = job_from_regs_q;

    sw_result            = '0;
    sw_result.valid      = sw_abort || sw_expire;
    sw_result.origin     = ORIGIN_SW;
    sw_result.outcome    = sw_abort ? OUT_ABORTED : OUT_DEFERRED;
    sw_result.seg        = sw_pending_q ? sw_seg_q : job_seg_q;
    sw_result.entry      = sw_pending_q ? sw_entry_q : job_entry_q;
    sw_result.from_regs  = sw_pending_q ? sw_from_regs_q : job_from_regs_q;
  end

  // one result a cycle; a software result that meets another waits one cycle. The segment
  // fields are chosen from registers, so the acknowledge reaches only the valid, origin and
  // outcome. They matter for software runs alone, because a deferred slice leaves no record.
  always_comb begin
    if (ctrl_result_i.valid) begin
      result_o = ctrl_result_i;
    end else if (held_result_q.valid) begin
      result_o = held_result_q;
    end else begin
      result_o = sw_waiting ? sw_result : job_result;
      result_o.valid = job_timeout || sw_result.valid;
      result_o.origin = job_timeout ? job_origin_q : ORIGIN_SW;
      result_o.outcome = (job_timeout || !sw_abort) ? OUT_DEFERRED : OUT_ABORTED;
    end
  end

  assign sw_blocked = ctrl_result_i.valid || held_result_q.valid || job_timeout;

  assign held_free  = !held_result_q.valid || !ctrl_result_i.valid;

  // power-on self-test and the runs of the windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SCHED_BOOT;
      logic_ready_q   <= 1'b0;
      job_origin_q    <= ORIGIN_POST;
      job_seg_q       <= '0;
      job_entry_q     <= '0;
      job_from_regs_q <= 1'b0;
      run_req_q       <= '0;
      held_result_q   <= '0;
      ack_defer_q     <= 1'b0;
    end else begin
      run_req_q.valid <= 1'b0;
      ack_defer_q     <= 1'b0;

      if (held_free) begin
        held_result_q.valid <= 1'b0;
      end
      if (sw_result.valid && sw_blocked) begin
        held_result_q <= sw_result;
      end

      unique case (state_q)
        SCHED_BOOT: begin
          if (lbist_post_en_i) begin
            state_q                 <= SCHED_POST;
            run_req_q.valid         <= 1'b1;
            run_req_q.origin        <= ORIGIN_POST;
            run_req_q.seg           <= '0;
            run_req_q.from_regs     <= 1'b0;
            run_req_q.entry         <= '0;
            run_req_q.held_in_reset <= 1'b1;
          end else begin
            state_q <= SCHED_NOPOST;
          end
        end

        SCHED_NOPOST: begin
          state_q       <= SCHED_IDLE;
          logic_ready_q <= 1'b1;
        end

        SCHED_POST: begin
          if (ctrl_run_end_i) begin
            state_q       <= SCHED_IDLE;
            logic_ready_q <= 1'b1;
          end
        end

        SCHED_IDLE: begin
          if (qsc_go) begin
            state_q         <= SCHED_WAIT;
            job_origin_q    <= pick_sw ? ORIGIN_SW : ORIGIN_SLICE;
            job_seg_q       <= sw_seg_q;
            job_entry_q     <= sw_entry_q;
            job_from_regs_q <= pick_sw && sw_from_regs_q;
          end
        end

        // the live segments and SEG_EN are sampled in the cycle the acknowledge is first seen
        SCHED_WAIT: begin
          if (qsc_cancel || job_timeout) begin
            state_q <= SCHED_IDLE;
          end
          if (ack_seen && !qsc_cancel) begin
            state_q                 <= SCHED_RUN;
            run_req_q.valid         <= 1'b1;
            run_req_q.origin        <= job_origin_q;
            run_req_q.seg           <= job_sw ? job_seg_q : seg_pick;
            run_req_q.from_regs     <= job_from_regs_q;
            run_req_q.entry         <= job_sw ? job_entry_q : next_entry_q[seg_pick];
            run_req_q.held_in_reset <= 1'b0;
            if (!job_sw) begin
              job_seg_q   <= seg_pick;
              job_entry_q <= next_entry_q[seg_pick];
            end
          end else if (ack_seen && window_unused && !(job_sw && (regs_i.abort || sw_expire))) begin
            ack_defer_q             <= 1'b1;
            held_result_q           <= '0;
            held_result_q.valid     <= 1'b1;
            held_result_q.origin    <= job_origin_q;
            held_result_q.outcome   <= OUT_DEFERRED;
            held_result_q.seg       <= job_sw ? job_seg_q : rot_q;
            held_result_q.entry     <= job_sw ? job_entry_q : next_entry_q[rot_q];
            held_result_q.from_regs <= job_from_regs_q;
          end
        end

        SCHED_RUN: begin
          if (ctrl_run_end_i) begin
            state_q <= SCHED_IDLE;
          end
        end

        default: state_q <= SCHED_BOOT;
      endcase
    end
  end

  // software starts, checked by the register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_pending_q   <= 1'b0;
      sw_seg_q       <= '0;
      sw_entry_q     <= '0;
      sw_from_regs_q <= 1'b0;
      sw_age_q       <= '0;
    end else begin
      if (regs_i.start) begin
        sw_pending_q   <= 1'b1;
        sw_seg_q       <= regs_i.run_seg;
        sw_entry_q     <= regs_i.run_entry;
        sw_from_regs_q <= regs_i.run_from_regs;
        sw_age_q       <= AGE_W'(1);
      end else begin
        if (regs_i.abort || sw_expire || (qsc_go && pick_sw)) begin
          sw_pending_q <= 1'b0;
        end
        if (sw_waiting && sw_age_q != '1) begin
          sw_age_q <= sw_age_q + 1'b1;
        end
      end
    end
  end

  // age of the request while it waits for its acknowledge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_age_q <= '0;
      late_q    <= 1'b0;
    end else begin
      if (!qsc_req_o) begin
        req_age_q <= '0;
        late_q    <= 1'b0;
      end else begin
        if (req_age_q != '1) begin
          req_age_q <= req_age_q + 1'b1;
        end
        if (expire) begin
          late_q <= 1'b1;
        end
      end
    end
  end

  // slicing timer, rotation and the next entry of each segment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_cnt_q  <= '0;
      slice_due_q  <= 1'b0;
      rot_q        <= '0;
      defer_run_q  <= '0;
      next_entry_q <= '0;
    end else begin
      if (regs_i.slice_period_we || slice_end) begin
        slice_cnt_q <= '0;
      end else if (slice_count) begin
        if (slice_cnt_q + 24'd1 >= regs_i.slice_period) begin
          slice_cnt_q <= '0;
          slice_due_q <= 1'b1;
        end else begin
          slice_cnt_q <= slice_cnt_q + 24'd1;
        end
      end

      if (qsc_go && pick_slice) begin
        slice_due_q <= 1'b0;
      end

      if (defer_slice) begin
        defer_run_q <= defer_run_q + 1'b1;
      end else if (slice_end) begin
        defer_run_q <= '0;
      end

      if (waiting && !job_sw && ack_seen && !window_unused) begin
        rot_q <= seg_wrap({1'b0, seg_pick} + 1'b1);
      end

      // the list starts over after its last entry or a not-run
      if (qsc_done && !job_sw) begin
        if (ctrl_result_i.outcome == OUT_NOT_RUN || ctrl_result_last_i) begin
          next_entry_q[job_seg_q] <= '0;
        end else begin
          next_entry_q[job_seg_q] <= job_entry_q + 1'b1;
        end
      end
    end
  end

  // quiesce handshake
  cmb_qsc u_qsc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .go_i         (qsc_go),
      .cancel_i     (qsc_cancel),
      .done_i       (qsc_done),
      .timeout_i    (regs_i.qsc_timeout),
      .free_o       (qsc_free),
      .granted_o    (qsc_granted),
      .grant_evt_o  (qsc_grant_evt),
      .timeout_evt_o(qsc_timeout_evt),
      .stuck_evt_o  (qsc_stuck_evt),
      .qsc_req_o    (qsc_req_o),
      .qsc_ack_i    (qsc_ack_i)
  );

  assign run_req_o       = run_req_q;
  assign hold_release_o  = (state_q == SCHED_NOPOST);
  assign post_busy_o     = (state_q == SCHED_POST) || (state_q == SCHED_BOOT && lbist_post_en_i);
  assign post_done_evt_o = (state_q == SCHED_POST) && ctrl_run_end_i;
  assign window_o        = qsc_req_o;
  assign slice_busy_o    = qsc_req_o && !job_sw;
  assign defer_inc_o     = defer_slice;
  assign defer_evt_o     = defer_slice && defer_run_q == 3'd7;
  assign timeout_evt_o   = expire || qsc_stuck_evt;
  assign next_entry_o    = next_entry_q;
  assign logic_ready_o   = logic_ready_q;

`ifndef SYNTHESIS
  logic [16:0] wait_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cnt_q <= '0;
    end else if (!waiting) begin
      wait_cnt_q <= '0;
    end else if (wait_cnt_q != '1) begin
      wait_cnt_q <= wait_cnt_q + 1'b1;
    end
  end

  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_raise_after_ack_low :
  assert property (!qsc_req_o ##1 qsc_req_o |-> $past(!qsc_ack_i));

  a_test_in_window :
  assert property (logic_ready_o && ctrl_busy_i |-> qsc_req_o && qsc_ack_i);

  a_grant_is_run :
  assert property (qsc_granted == (state_q == SCHED_RUN));

  a_grant_from_wait :
  assert property (qsc_grant_evt |-> $past(waiting) && run_req_o.valid);

  a_expire_seen :
  assert property (expire |=> qsc_timeout_evt);

  a_timeout_seen :
  assert property (qsc_timeout_evt |-> $past(expire));

  a_wait_bound :
  assert property (waiting && regs_i.qsc_timeout != '0 |->
                   wait_cnt_q <= {1'b0, regs_i.qsc_timeout});

  a_request_when_idle :
  assert property (run_req_o.valid |-> !ctrl_busy_i);

  a_no_result_lost :
  assert property (!(held_result_q.valid && ctrl_result_i.valid && sw_result.valid) &&
                   !(sw_result.valid && sw_blocked && ack_seen && window_unused));

  a_ready_after_post :
  assert property (logic_ready_o |-> !post_busy_o && state_q != SCHED_POST);
`endif

endmodule
