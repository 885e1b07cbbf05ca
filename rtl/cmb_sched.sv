module cmb_sched #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG),
    localparam int unsigned NS = cmb_pkg::NUM_STREAMS_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    input logic post_en_i,
    input logic fuse_done_i,
    input logic [cmb_pkg::BUDGET_W-1:0] budget_i,
    input logic sw_start_i,
    input cmb_pkg::cmb_run_req_t sw_run_i,
    input logic [cmb_pkg::MAX_PWIDTH-1:0] sw_cmp_mask_i,
    input logic sw_abort_i,
    input logic release_i,
    input logic lock_i,
    output logic march_start_o,
    output cmb_pkg::cmb_run_req_t march_run_o,
    output logic [cmb_pkg::MAX_PWIDTH-1:0] march_cmp_mask_o,
    output logic march_abort_o,
    input logic march_busy_i,
    input logic march_done_i,
    input logic march_fail_i,
    input logic march_software_i,
    input logic ana_busy_i,
    input logic [NM-1:0] ana_we_i,
    input logic [NM-1:0] tt_busy_i,
    output logic [NM-1:0] hold_mask_o,
    // quiesce handshake
    output logic qsc_req_o,
    output logic [NS-1:0] qsc_streams_o,
    output logic qsc_tables_o,
    input logic qsc_ack_i,
    input logic [NS-1:0] stream_live_i,
    input logic [15:0] qsc_timeout_i,
    output logic qsc_timeout_evt_o,
    // slicing and ecc-triggered tests
    input logic [23:0] slice_period_i,
    input logic slice_period_we_i,
    input logic [NM-1:0] ecc_ce_i,
    input logic [NM-1:0] ecc_ue_i,
    input logic [7:0] ecc_thresh_i,
    output logic [NM-1:0][7:0] ecc_cnt_o,
    output logic ecc_evt_o,
    input logic tt_sweep_i,
    input logic tt_target_pending_i,
    input logic sw_target_go_i,
    input logic tt_active_i,
    input logic [4:0] tt_macro_i,
    input logic tt_pass_evt_i,
    output logic ecc_target_go_o,
    output logic [4:0] ecc_target_o,
    // repair manager
    input logic [NM-1:0] rep_pending_i,
    input logic rep_busy_i,
    output logic [NM-1:0] window_o,
    input logic rep_run_req_i,
    input cmb_pkg::cmb_run_req_t rep_run_i,
    input logic [cmb_pkg::MAX_PWIDTH-1:0] rep_cmp_mask_i,
    output logic rep_run_ack_o,
    // status
    output logic post_busy_o,
    output logic fuse_wait_o,
    output logic post_fail_o,
    output logic post_done_evt_o,
    output logic mem_ready_o,
    output logic wait_release_o,
    output logic sw_busy_o,
    output logic start_ok_o,
    output logic [NM-1:0] dropped_o,
    output logic sw_end_o,
    output logic sw_empty_o,
    output logic sw_end_aborted_o
);

  import cmb_pkg::*;

  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned IDX_W = (NM > 1) ? $clog2(NM) : 1;
  localparam int unsigned POS_W = $clog2(NM + 1);

  typedef logic [NM-1:0][IDX_W-1:0] order_t;

  // deepest class first, lowest index first among equal depths
  function automatic order_t post_order(cmb_cfg_t cfg);
    order_t order;
    logic [NM-1:0] taken;
    logic [IDX_W-1:0] best;
    int unsigned best_depth;
    logic found;
    order = '0;
    taken = '0;
    for (int unsigned k = 0; k < NM; k++) begin
      best       = '0;
      best_depth = 0;
      found      = 1'b0;
      for (int unsigned m = 0; m < NM; m++) begin
        if (!taken[m] && (!found || macro_depth(cfg, m) > best_depth)) begin
          best       = IDX_W'(m);
          best_depth = macro_depth(cfg, m);
          found      = 1'b1;
        end
      end
      taken[best] = 1'b1;
      order[k]    = best;
    end
    return order;
  endfunction

  localparam order_t ORDER = post_order(CFG);

  typedef enum logic [2:0] {
    SCHED_FUSE,
    SCHED_LOAD,
    SCHED_ISSUE,
    SCHED_RUN,
    SCHED_REPAIR,
    SCHED_SETTLE,
    SCHED_WAIT_RELEASE,
    SCHED_READY
  } sched_state_e;

  sched_state_e state_q;
  logic [POS_W-1:0] pos_q;
  logic [NM-1:0] wave_mask_q;
  logic fail_acc_q;
  logic post_fail_q;
  logic post_done_evt_q;
  logic mem_ready_q;
  logic release_q;

  // cycles from the analyzer going idle to the fence update
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = 2;
  logic [SETTLE_W-1:0] settle_q;

  logic [BUDGET_W-1:0] budget;
  logic [31:0] wave_end;
  logic [NM-1:0] order_sel;
  logic [NM-1:0] wave_mask;
  cmb_run_req_t auto_run;

  // launch sources
  logic eng_free;
  logic ana_quiet;
  logic we_d1_q;
  logic we_d2_q;
  logic issue;
  logic sw_launch;
  logic win_launch;
  logic rep_take;
  logic march_start_q;
  cmb_run_req_t march_run_q;
  logic [MAX_PWIDTH-1:0] march_cmp_mask_q;
  logic march_abort_q;

  // software run
  logic sw_take;
  logic sw_active_q;
  logic sw_pending_q;
  logic sw_wait_q;
  logic sw_launched_q;
  cmb_run_req_t sw_run_q;
  logic [MAX_PWIDTH-1:0] sw_cmp_q;
  logic [NS-1:0] sw_streams_q;
  logic sw_tables_q;
  logic [NM-1:0] hold_mask_q;
  logic abort_req;
  logic abort_early;
  logic abort_hold_q;
  logic sw_prelaunch;
  logic sw_ending;
  logic post_end;
  logic start_ok_q;
  logic sw_end;
  logic sw_end_aborted;
  logic sw_end_q;
  logic sw_empty_q;
  logic sw_aborted_q;
  logic [NM-1:0] dropped_q;
  logic [NS-1:0] sw_streams;
  logic sw_tables;

  // windows
  logic ready;
  logic sw_cancel;
  logic pick_sw;
  logic job_sw;
  logic sw_requested;
  logic sw_granted;
  logic sw_grant;
  logic sw_timeout;
  logic sw_none;
  logic win_load;
  logic [NM-1:0] own_mask;
  logic test_start;
  logic test_end;
  logic [NM-1:0] win_mask;
  logic qsc_granted;
  logic [NM-1:0] qsc_window;
  logic qsc_stuck_evt;
  logic repair_done;
  logic [NM-1:0] pend_scope;
  logic table_due;

  // wave composition
  always_comb begin
    if (budget_i == '0 || 32'(budget_i) > CFG.max_active) begin
      budget = BUDGET_W'(CFG.max_active);
    end else begin
      budget = budget_i;
    end
    wave_end = 32'(pos_q) + 32'(budget);
  end

  for (genvar i = 0; i < NM; i++) begin : g_order
    localparam int unsigned POSITION = i;
    assign order_sel[i] = (POSITION >= 32'(pos_q)) && (POSITION < wave_end);
    assign wave_mask[ORDER[i]] = order_sel[i];
  end

  always_comb begin
    auto_run              = '0;
    auto_run.mask[NM-1:0] = wave_mask_q;
    auto_run.builtin      = 1'b1;
    auto_run.addr_hi      = '1;
  end

  // shared conditions
  assign eng_free  = !march_busy_i && !ana_busy_i && !march_start_q;
  assign ana_quiet = (ana_we_i == '0) && !we_d1_q && !we_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_d1_q <= 1'b0;
      we_d2_q <= 1'b0;
    end else begin
      we_d1_q <= (ana_we_i != '0);
      we_d2_q <= we_d1_q;
    end
  end

  // POST sequence and release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SCHED_FUSE;
      pos_q           <= '0;
      wave_mask_q     <= '0;
      fail_acc_q      <= 1'b0;
      post_fail_q     <= 1'b0;
      post_done_evt_q <= 1'b0;
      mem_ready_q     <= 1'b0;
      settle_q        <= '0;
      release_q       <= 1'b0;
    end else begin
      post_done_evt_q <= 1'b0;
      unique case (state_q)
        SCHED_FUSE: begin
          if (fuse_done_i) begin
            state_q <= post_en_i ? SCHED_LOAD : SCHED_WAIT_RELEASE;
          end
        end
        SCHED_LOAD: begin
          wave_mask_q <= wave_mask;
          pos_q       <= (wave_end >= NM) ? POS_W'(NM) : wave_end[POS_W-1:0];
          state_q     <= SCHED_ISSUE;
        end
        SCHED_ISSUE: begin
          if (eng_free) begin
            state_q <= SCHED_RUN;
          end
        end
        SCHED_RUN: begin
          if (march_done_i) begin
            fail_acc_q <= fail_acc_q || march_fail_i;
            state_q    <= (pos_q == POS_W'(NM)) ? SCHED_REPAIR : SCHED_LOAD;
          end
        end
        // every macro is in the window until the last pending repair is carried out
        SCHED_REPAIR: begin
          if (repair_done) begin
            state_q  <= SCHED_SETTLE;
            settle_q <= SETTLE_W'(SETTLE_CYCLES);
          end
        end
        // the last verdicts and the fences that follow them land before mem_ready
        SCHED_SETTLE: begin
          if (!ana_busy_i) begin
            if (settle_q == '0) begin
              state_q         <= SCHED_READY;
              post_fail_q     <= fail_acc_q;
              post_done_evt_q <= 1'b1;
              mem_ready_q     <= 1'b1;
            end else begin
              settle_q <= settle_q - SETTLE_W'(1);
            end
          end
        end
        // a release waits for the software run and the repairs it found
        SCHED_WAIT_RELEASE: begin
          if (release_i || release_q) begin
            if (repair_done && !sw_take && !sw_active_q) begin
              state_q         <= SCHED_READY;
              post_done_evt_q <= 1'b1;
              mem_ready_q     <= 1'b1;
              release_q       <= 1'b0;
            end else begin
              release_q <= 1'b1;
            end
          end
        end
        SCHED_READY: ;
        default: state_q <= SCHED_FUSE;
      endcase
    end
  end

  // before mem_ready every pending repair counts, after it those of the window
  assign pend_scope = (state_q == SCHED_READY) ? win_mask : '1;
  assign repair_done = !rep_busy_i && (rep_pending_i & pend_scope) == '0 && ana_quiet && eng_free &&
      !rep_run_req_i;

  assign issue = (state_q == SCHED_ISSUE) && eng_free;
  assign ready = (state_q == SCHED_READY);

  // software runs
  assign sw_take = sw_start_i && start_ok_q;
  assign sw_cancel = sw_abort_i && sw_active_q;

  always_comb begin
    sw_streams = '0;
    sw_tables  = 1'b0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (m < NH) begin
        sw_streams[m/2] = sw_streams[m/2] || sw_run_i.mask[m];
      end else begin
        sw_tables = sw_tables || sw_run_i.mask[m];
      end
    end
  end

  // before mem_ready a run starts without a window, after the repair in progress
  assign sw_launch = (state_q == SCHED_WAIT_RELEASE) && sw_pending_q && eng_free && !rep_busy_i &&
      ((tt_busy_i & hold_mask_q) == '0);

  // an abort before the grant ends the run without a launch
  assign abort_early = sw_wait_q || sw_requested;
  // only the run's own end makes an abort moot, not the end of a repair run it waits for
  assign abort_req = sw_cancel && !(march_done_i && sw_launched_q) && !abort_early;
  assign sw_prelaunch = ((state_q == SCHED_WAIT_RELEASE) && sw_take) || sw_pending_q || sw_granted;
  assign sw_ending = (march_done_i && sw_launched_q) || sw_end_q;

  // ends without a launch
  always_comb begin
    sw_end         = 1'b0;
    sw_end_aborted = 1'b0;
    if (sw_cancel && abort_early) begin
      sw_end         = 1'b1;
      sw_end_aborted = 1'b1;
    end else if (sw_timeout || (sw_wait_q && qsc_stuck_evt)) begin
      sw_end         = 1'b1;
      sw_end_aborted = 1'b1;
    end else if (sw_none) begin
      sw_end         = 1'b1;
      sw_end_aborted = sw_abort_i;
    end
  end

  // POST or the fuse load hands over to WAIT_RELEASE or READY at the end of this cycle
  assign post_end = (state_q == SCHED_FUSE && fuse_done_i && !post_en_i) ||
      (state_q == SCHED_SETTLE && !ana_busy_i && settle_q == '0);

  // start_ok is registered to keep the run state off the register file's accept path. It is
  // loaded from the next state and run, so it rises in the cycle in which POST_BUSY falls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_active_q   <= 1'b0;
      sw_pending_q  <= 1'b0;
      sw_wait_q     <= 1'b0;
      sw_launched_q <= 1'b0;
      hold_mask_q   <= '0;
      abort_hold_q  <= 1'b0;
      march_abort_q <= 1'b0;
      start_ok_q    <= 1'b0;
      sw_end_q      <= 1'b0;
      sw_empty_q    <= 1'b0;
      sw_aborted_q  <= 1'b0;
      dropped_q     <= '0;
      sw_streams_q  <= '0;
      sw_tables_q   <= 1'b0;
    end else begin
      start_ok_q <= (state_q == SCHED_WAIT_RELEASE || state_q == SCHED_READY || post_end) &&
          !sw_take && !(sw_active_q && !sw_ending);

      if (sw_take) begin
        sw_active_q <= 1'b1;
      end else if (sw_ending) begin
        sw_active_q <= 1'b0;
      end

      sw_pending_q <= ((sw_take && state_q == SCHED_WAIT_RELEASE) || sw_pending_q) && !sw_launch;
      sw_wait_q <= (sw_take && ready) || (sw_wait_q && !pick_sw && !sw_cancel && !qsc_stuck_evt);
      if (sw_take) begin
        hold_mask_q  <= (state_q == SCHED_READY) ? '0 : sw_run_i.mask[NM-1:0];
        dropped_q    <= '0;
        sw_streams_q <= sw_streams;
        sw_tables_q  <= sw_tables;
      end else if (sw_launch) begin
        hold_mask_q <= '0;
      end

      if (sw_launch || (win_launch && job_sw)) begin
        sw_launched_q <= 1'b1;
      end else if (march_done_i) begin
        sw_launched_q <= 1'b0;
      end

      // the engine ignores an abort before its start, so an abort of a waiting run is held
      // until the cycle after the launch
      abort_hold_q  <= (abort_hold_q || abort_req) && sw_prelaunch;
      march_abort_q <= (abort_req || abort_hold_q) && !sw_prelaunch && sw_launched_q;

      sw_end_q <= sw_end;
      if (sw_end) begin
        sw_empty_q   <= 1'b1;
        sw_aborted_q <= sw_end_aborted;
      end else if (sw_launch || (win_launch && job_sw)) begin
        sw_empty_q   <= 1'b0;
        sw_aborted_q <= 1'b0;
      end

      if (sw_grant) begin
        dropped_q <= sw_run_q.mask[NM-1:0] & ~qsc_window;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sw_take) begin
      sw_run_q          <= sw_run_i;
      sw_run_q.software <= 1'b1;
      sw_cmp_q          <= sw_cmp_mask_i;
    end
  end

  // before mem_ready a software run closes the window, except to the repair in progress
  always_comb begin
    unique case (state_q)
      SCHED_REPAIR:       window_o = '1;
      SCHED_WAIT_RELEASE: window_o = {NM{!sw_active_q || rep_busy_i}};
      default:            window_o = win_mask;
    endcase
  end

  // repair runs
  assign rep_take = rep_run_req_i && (window_o != '0) && eng_free &&
      ((rep_run_i.mask[NM-1:0] & ~window_o) == '0) && ((tt_busy_i & rep_run_i.mask[NM-1:0]) == '0);

  // march engine request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      march_start_q <= 1'b0;
    end else begin
      march_start_q <= issue || sw_launch || win_launch || rep_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      march_run_q      <= auto_run;
      march_cmp_mask_q <= '0;
    end else if (sw_launch) begin
      march_run_q      <= sw_run_q;
      march_cmp_mask_q <= sw_cmp_q;
    end else if (rep_take) begin
      march_run_q      <= rep_run_i;
      march_cmp_mask_q <= rep_cmp_mask_i;
    end else if (win_load) begin
      if (job_sw) begin
        march_run_q              <= sw_run_q;
        march_run_q.mask         <= '0;
        march_run_q.mask[NM-1:0] <= own_mask;
        march_cmp_mask_q         <= sw_cmp_q;
      end else begin
        march_run_q              <= '0;
        march_run_q.mask[NM-1:0] <= own_mask;
        march_run_q.builtin      <= 1'b1;
        march_run_q.addr_hi      <= '1;
        march_cmp_mask_q         <= '0;
      end
    end
  end

  // windows and the quiesce handshake
  cmb_sched_win #(
      .CFG(CFG)
  ) u_win (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (ready),
      .mem_ready_i      (mem_ready_q),
      .lock_i           (lock_i),
      .sw_wait_i        (sw_wait_q),
      .sw_abort_i       (sw_cancel),
      .sw_streams_i     (sw_streams_q),
      .sw_tables_i      (sw_tables_q),
      .sw_mask_i        (sw_run_q.mask[NM-1:0]),
      .pick_sw_o        (pick_sw),
      .job_sw_o         (job_sw),
      .sw_requested_o   (sw_requested),
      .sw_granted_o     (sw_granted),
      .sw_grant_o       (sw_grant),
      .sw_timeout_o     (sw_timeout),
      .sw_none_o        (sw_none),
      .eng_free_i       (eng_free),
      .ana_busy_i       (ana_busy_i),
      .ana_quiet_i      (ana_quiet),
      .march_start_i    (march_start_q),
      .march_done_i     (march_done_i),
      .run_mask_i       (march_run_q.mask[NM-1:0]),
      .tt_busy_i        (tt_busy_i),
      .load_o           (win_load),
      .own_mask_o       (own_mask),
      .launch_o         (win_launch),
      .test_start_o     (test_start),
      .test_end_o       (test_end),
      .rep_pending_i    (rep_pending_i),
      .repair_done_i    (repair_done),
      .table_due_i      (table_due),
      .win_mask_o       (win_mask),
      .slice_period_i   (slice_period_i),
      .slice_period_we_i(slice_period_we_i),
      .qsc_req_o        (qsc_req_o),
      .qsc_streams_o    (qsc_streams_o),
      .qsc_tables_o     (qsc_tables_o),
      .qsc_ack_i        (qsc_ack_i),
      .stream_live_i    (stream_live_i),
      .qsc_timeout_i    (qsc_timeout_i),
      .qsc_granted_o    (qsc_granted),
      .qsc_window_o     (qsc_window),
      .stuck_evt_o      (qsc_stuck_evt),
      .timeout_evt_o    (qsc_timeout_evt_o)
  );

  // ecc counters and triggers
  cmb_ecc #(
      .CFG(CFG)
  ) u_ecc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ce_i               (ecc_ce_i),
      .ue_i               (ecc_ue_i),
      .thresh_i           (ecc_thresh_i),
      .lock_i             (lock_i),
      .hold_i             (rep_pending_i),
      .mem_ready_i        (mem_ready_q),
      .tt_sweep_i         (tt_sweep_i),
      .tt_target_pending_i(tt_target_pending_i),
      .sw_target_go_i     (sw_target_go_i),
      .tt_active_i        (tt_active_i),
      .tt_macro_i         (tt_macro_i),
      .tt_pass_evt_i      (tt_pass_evt_i),
      .run_start_i        (test_start),
      .run_end_i          (test_end),
      .run_mask_i         (march_run_q.mask[NM-1:0]),
      .cnt_o              (ecc_cnt_o),
      .evt_o              (ecc_evt_o),
      .target_go_o        (ecc_target_go_o),
      .target_o           (ecc_target_o),
      .table_due_o        (table_due)
  );

  assign march_start_o = march_start_q;
  assign march_run_o = march_run_q;
  assign march_cmp_mask_o = march_cmp_mask_q;
  assign march_abort_o = march_abort_q;
  assign rep_run_ack_o = rep_take;

  // status
  assign post_busy_o = (state_q == SCHED_FUSE) || (state_q == SCHED_LOAD) ||
      (state_q == SCHED_ISSUE) || (state_q == SCHED_RUN) || (state_q == SCHED_REPAIR) ||
      (state_q == SCHED_SETTLE);
  assign fuse_wait_o = (state_q == SCHED_FUSE);
  assign post_fail_o = post_fail_q;
  assign post_done_evt_o = post_done_evt_q;
  assign mem_ready_o = mem_ready_q;
  assign wait_release_o = (state_q == SCHED_WAIT_RELEASE);
  assign sw_busy_o = sw_active_q;
  assign start_ok_o = start_ok_q;
  assign hold_mask_o = hold_mask_q | qsc_window;
  assign dropped_o = dropped_q;
  assign sw_end_o = sw_end_q;
  assign sw_empty_o = sw_empty_q;
  assign sw_end_aborted_o = sw_aborted_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_no_start_while_busy :
  assert property (march_start_o |-> !march_busy_i);

  a_no_start_while_analyzing :
  assert property (march_start_o |-> !ana_busy_i);

  a_one_launch :
  assert property ($onehot0({issue, sw_launch, win_launch, rep_take}));

  a_start_one_cycle :
  assert property (march_start_o |=> !march_start_o);

  a_sw_start_allowed :
  assert property (sw_start_i |-> start_ok_o);

  a_start_ok_status :
  assert property (start_ok_o == (!post_busy_o && !sw_busy_o));

  a_abort_only_software :
  assert property (march_abort_o |-> sw_busy_o && sw_launched_q);

  a_done_source :
  assert property (march_done_i && sw_launched_q |-> march_software_i);

  a_post_done_source :
  assert property (march_done_i && state_q == SCHED_RUN |-> !march_software_i);

  a_mem_ready_stays :
  assert property (mem_ready_o |=> mem_ready_o);

  a_done_evt_one_cycle :
  assert property (post_done_evt_o |=> !post_done_evt_o);

  a_done_evt_ready :
  assert property (post_done_evt_o |-> mem_ready_o && !post_busy_o);

  a_ready_not_busy :
  assert property (mem_ready_o |-> !post_busy_o && !wait_release_o);

  a_wave_not_empty :
  assert property (state_q == SCHED_ISSUE |-> wave_mask_q != '0);

  a_window_granted :
  assert property (mem_ready_o && window_o != '0 |-> qsc_granted && qsc_req_o);

  a_run_in_window :
  assert property (mem_ready_o && march_start_o |-> (march_run_o.mask[NM-1:0] & ~qsc_window) == '0);

  a_launch_window_closed :
  assert property (sw_launch |-> window_o == '0);

  a_run_tester_left :
  assert property (march_start_o |-> (tt_busy_i & march_run_o.mask[NM-1:0]) == '0);

  a_repair_in_window :
  assert property (rep_run_ack_o |-> (rep_run_i.mask[NM-1:0] & ~window_o) == '0 && !march_busy_i &&
      !ana_busy_i);

  a_end_once :
  assert property (sw_end_o |-> sw_busy_o && !sw_launched_q);
`endif

endmodule
