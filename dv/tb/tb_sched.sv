module tb;

  import cmb_pkg::*;

`ifdef CMB_SMALL
  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
`else
  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
`endif
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NS = NUM_STREAMS_MAX;
  localparam int unsigned NSTR = num_streams(CFG);
  localparam int unsigned ENGINE_OVERHEAD = 12;
  localparam int unsigned GAP_MAX = 4;
  // cycles from the last busy cycle of the analyzer or the repair manager to the end of POST,
  // for the quiet time after an analyzer write and the fences that follow the last verdicts
  localparam int unsigned SETTLE = 8;
  localparam int unsigned POST_LIMIT = 52000;
  localparam int unsigned RUN_W = $bits(cmb_run_req_t);
  localparam int unsigned SW_RUN_LIMIT = 30000;

  logic clk;
  logic rst_n;
  logic post_en;
  logic fuse_done;
  logic [BUDGET_W-1:0] budget;
  logic sw_start;
  cmb_run_req_t sw_run;
  logic [MAX_PWIDTH-1:0] sw_cmp_mask;
  logic sw_abort;
  logic release_mem;
  logic lock;
  logic march_start;
  cmb_run_req_t march_run;
  logic [MAX_PWIDTH-1:0] march_cmp_mask;
  logic march_abort;
  logic march_busy;
  logic march_done;
  logic march_fail;
  logic march_software;
  logic ana_busy;
  logic [NM-1:0] ana_we;
  logic [NM-1:0] tt_busy;
  logic [NM-1:0] hold_mask;
  logic qsc_req;
  logic [NS-1:0] qsc_streams;
  logic qsc_tables;
  logic qsc_ack;
  logic [NS-1:0] stream_live;
  logic [15:0] qsc_timeout;
  logic qsc_timeout_evt;
  logic [23:0] slice_period;
  logic slice_period_we;
  logic [NM-1:0] ecc_ce;
  logic [NM-1:0] ecc_ue;
  logic [7:0] ecc_thresh;
  logic [NM-1:0][7:0] ecc_cnt;
  logic ecc_evt;
  logic tt_sweep;
  logic tt_target_pending;
  logic sw_target_go;
  logic tt_active;
  logic [4:0] tt_macro;
  logic tt_pass_evt;
  logic ecc_target_go;
  logic [4:0] ecc_target;
  logic [NM-1:0] rep_pending;
  logic rep_busy;
  logic [NM-1:0] window;
  logic rep_req;
  cmb_run_req_t rep_run;
  logic [MAX_PWIDTH-1:0] rep_cmp_mask;
  logic rep_ack;
  logic post_busy;
  logic post_fail;
  logic post_done_evt;
  logic mem_ready;
  logic wait_release;
  logic sw_busy;
  logic start_ok;
  logic [NM-1:0] dropped;
  logic sw_end;
  logic sw_empty;
  logic sw_end_aborted;

  cmb_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .post_en_i          (post_en),
      .fuse_done_i        (fuse_done),
      .budget_i           (budget),
      .sw_start_i         (sw_start),
      .sw_run_i           (sw_run),
      .sw_cmp_mask_i      (sw_cmp_mask),
      .sw_abort_i         (sw_abort),
      .release_i          (release_mem),
      .lock_i             (lock),
      .march_start_o      (march_start),
      .march_run_o        (march_run),
      .march_cmp_mask_o   (march_cmp_mask),
      .march_abort_o      (march_abort),
      .march_busy_i       (march_busy),
      .march_done_i       (march_done),
      .march_fail_i       (march_fail),
      .march_software_i   (march_software),
      .ana_busy_i         (ana_busy),
      .ana_we_i           (ana_we),
      .tt_busy_i          (tt_busy),
      .hold_mask_o        (hold_mask),
      .qsc_req_o          (qsc_req),
      .qsc_streams_o      (qsc_streams),
      .qsc_tables_o       (qsc_tables),
      .qsc_ack_i          (qsc_ack),
      .stream_live_i      (stream_live),
      .qsc_timeout_i      (qsc_timeout),
      .qsc_timeout_evt_o  (qsc_timeout_evt),
      .slice_period_i     (slice_period),
      .slice_period_we_i  (slice_period_we),
      .ecc_ce_i           (ecc_ce),
      .ecc_ue_i           (ecc_ue),
      .ecc_thresh_i       (ecc_thresh),
      .ecc_cnt_o          (ecc_cnt),
      .ecc_evt_o          (ecc_evt),
      .tt_sweep_i         (tt_sweep),
      .tt_target_pending_i(tt_target_pending),
      .sw_target_go_i     (sw_target_go),
      .tt_active_i        (tt_active),
      .tt_macro_i         (tt_macro),
      .tt_pass_evt_i      (tt_pass_evt),
      .ecc_target_go_o    (ecc_target_go),
      .ecc_target_o       (ecc_target),
      .rep_pending_i      (rep_pending),
      .rep_busy_i         (rep_busy),
      .window_o           (window),
      .rep_run_req_i      (rep_req),
      .rep_run_i          (rep_run),
      .rep_cmp_mask_i     (rep_cmp_mask),
      .rep_run_ack_o      (rep_ack),
      .post_busy_o        (post_busy),
      .post_fail_o        (post_fail),
      .post_done_evt_o    (post_done_evt),
      .mem_ready_o        (mem_ready),
      .wait_release_o     (wait_release),
      .sw_busy_o          (sw_busy),
      .start_ok_o         (start_ok),
      .dropped_o          (dropped),
      .sw_end_o           (sw_end),
      .sw_empty_o         (sw_empty),
      .sw_end_aborted_o   (sw_end_aborted)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;

  // test knobs
  logic real_length;
  logic budget_changes;
  int unsigned fail_pct;
  int unsigned start_pct;
  int unsigned abort_pct;
  int unsigned release_pct;
  int unsigned fuse_delay;
  int unsigned ana_delay_max;
  int unsigned pend_pct;
  int unsigned tt_pct;
  int unsigned ecc_pct;
  int unsigned lock_pct;
  logic random_regs;

  // POST order from the depth classes, deepest first
  int unsigned order[NM];

  function automatic void build_order();
    int unsigned n;
    int unsigned limit;
    n     = 0;
    limit = 32'hFFFF_FFFF;
    while (n < NM) begin
      int unsigned depth;
      depth = 0;
      for (int unsigned m = 0; m < NM; m++) begin
        if (macro_depth(CFG, m) < limit && macro_depth(CFG, m) > depth) depth = macro_depth(CFG, m);
      end
      for (int unsigned m = 0; m < NM; m++) begin
        if (macro_depth(CFG, m) == depth) begin
          order[n] = m;
          n++;
        end
      end
      limit = depth;
    end
  endfunction

  function automatic int unsigned effective_budget(input logic [BUDGET_W-1:0] value);
    if (value == 0 || 32'(value) > CFG.max_active) return CFG.max_active;
    return 32'(value);
  endfunction

  function automatic int unsigned run_depth(input logic [MAX_MACROS-1:0] mask);
    int unsigned depth;
    depth = 0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (mask[m] && macro_depth(CFG, m) > depth) depth = macro_depth(CFG, m);
    end
    return depth;
  endfunction

  // macros of a request: history macros of the named streams, all table macros with tables
  function automatic logic [NM-1:0] group_macros(input logic [NS-1:0] streams, input logic tables);
    logic [NM-1:0] macros;
    for (int unsigned m = 0; m < NM; m++) begin
      macros[m] = (m < NH) ? streams[m/2] : tables;
    end
    return macros;
  endfunction

  function automatic logic [NS-1:0] mask_streams(input logic [NM-1:0] mask);
    logic [NS-1:0] streams;
    streams = '0;
    for (int unsigned m = 0; m < NH; m++) begin
      if (mask[m]) streams[m/2] = 1'b1;
    end
    return streams;
  endfunction

  function automatic logic mask_tables(input logic [NM-1:0] mask);
    return (mask >> NH) != '0;
  endfunction

  function automatic logic [NM-1:0] table_macros();
    return group_macros('0, 1'b1);
  endfunction

  function automatic logic [NM-1:0] stream_macros(input int unsigned s);
    return group_macros(NS'(1) << s, 1'b0);
  endfunction

  // a random software mask of at most max_active macros
  function automatic logic [NM-1:0] random_mask();
    logic [NM-1:0] mask;
    int unsigned count;
    mask  = '0;
    count = $urandom_range(1, CFG.max_active);
    for (int unsigned k = 0; k < count; k++) mask[$urandom_range(0, NM - 1)] = 1'b1;
    return mask;
  endfunction

  // fuse load stand-in
  int unsigned cycle;
  int unsigned since_reset;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      fuse_done   <= 1'b0;
    end else begin
      since_reset <= since_reset + 1;
      if (since_reset + 1 >= fuse_delay) fuse_done <= 1'b1;
    end
  end

  // March engine stand-in
  int unsigned engine_left;
  int unsigned engine_length;
  int unsigned engine_linger;
  logic engine_fail_plan;
  cmb_run_req_t engine_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      march_busy     <= 1'b0;
      march_done     <= 1'b0;
      march_fail     <= 1'b0;
      march_software <= 1'b0;
      engine_left    <= 0;
      engine_linger  <= 0;
      engine_run     <= '0;
    end else begin
      march_done <= 1'b0;
      march_fail <= 1'b0;
      if (march_start) begin
        engine_run     <= march_run;
        march_busy     <= 1'b1;
        march_software <= march_run.software;
        if (!march_run.software && real_length) begin
          engine_length = 10 * run_depth(march_run.mask) + ENGINE_OVERHEAD;
        end else begin
          engine_length = $urandom_range(3, 40);
        end
        engine_left      <= engine_length;
        engine_linger    <= ($urandom_range(0, 3) == 0) ? $urandom_range(1, 5) : 0;
        engine_fail_plan <= ($urandom_range(0, 99) < fail_pct);
      end else if (march_busy && engine_left > 0) begin
        engine_left <= engine_left - 1;
        if (march_abort && march_software && engine_left > 2) engine_left <= 2;
        if (engine_left == 1) begin
          march_done <= 1'b1;
          march_fail <= engine_fail_plan;
        end
        if (budget_changes && !march_software && engine_left == 2) begin
          budget <= BUDGET_W'($urandom_range(0, 15));
        end
      end else if (march_busy && engine_linger != 0) begin
        engine_linger <= engine_linger - 1;
      end else begin
        march_busy <= 1'b0;
      end
    end
  end

  // analyzer stand-in: busy from the start of a logical run to completion until a while after
  // its end, then writes the ANA words of the run's macros
  logic ana_run;
  int unsigned ana_left;
  logic [NM-1:0] ana_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ana_busy <= 1'b0;
      ana_run  <= 1'b0;
      ana_left <= 0;
      ana_we   <= '0;
      ana_mask <= '0;
    end else begin
      ana_we <= '0;
      if (march_start && !march_run.phys && !march_run.stop_on_fail && ana_delay_max != 0) begin
        ana_busy <= 1'b1;
        ana_run  <= 1'b1;
        ana_mask <= march_run.mask[NM-1:0];
      end else if (ana_run && march_done) begin
        ana_run  <= 1'b0;
        ana_left <= $urandom_range(1, ana_delay_max);
      end else if (ana_busy && !ana_run) begin
        if (ana_left <= 1) begin
          ana_busy <= 1'b0;
          ana_we   <= ana_mask;
        end
        ana_left <= ana_left - 1;
      end
    end
  end

  // repair manager stand-in: a repairable verdict on a planned macro makes a pending repair two
  // cycles after the write; the lowest pending macro inside the window is then carried out in a
  // few runs of its own
  logic [NM-1:0] pend_plan;
  logic [NM-1:0] pend_new;
  logic [NM-1:0] pend_inject;
  int unsigned rep_cur;
  int unsigned rep_steps;
  int unsigned rep_gap;
  logic rep_wait_done;
  int unsigned rep_runs;
  logic rogue;
  int unsigned rogue_macro;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_pending   <= '0;
      pend_new      <= '0;
      rep_busy      <= 1'b0;
      rep_cur       <= 0;
      rep_steps     <= 0;
      rep_gap       <= 0;
      rep_req       <= 1'b0;
      rep_run       <= '0;
      rep_cmp_mask  <= '0;
      rep_wait_done <= 1'b0;
    end else begin
      logic [NM-1:0] made;
      made = ana_we & pend_plan;
      for (int unsigned m = 0; m < NM; m++) begin
        if (ana_we[m] && ($urandom_range(0, 99) < pend_pct)) made[m] = 1'b1;
      end
      if (rep_busy) made[rep_cur] = 1'b0;
      pend_plan   <= pend_plan & ~ana_we;
      pend_new    <= made;
      rep_pending <= rep_pending | pend_new | pend_inject;
      pend_inject <= '0;

      if (!rep_busy && !rogue) begin
        for (int m = int'(NM) - 1; m >= 0; m--) begin
          if (rep_pending[m] && window[m]) begin
            rep_cur   <= m;
            rep_busy  <= 1'b1;
            rep_steps <= $urandom_range(1, 3);
            rep_gap   <= $urandom_range(0, 7);
          end
        end
      end else if (!rep_busy && rogue && rep_pending[rogue_macro]) begin
        // a request for a macro that may be outside the window, to see it held back
        rep_cur   <= rogue_macro;
        rep_busy  <= 1'b1;
        rep_steps <= 1;
        rep_gap   <= 0;
      end else if (rep_busy && !rep_req && !rep_wait_done) begin
        if (rep_gap != 0) begin
          rep_gap <= rep_gap - 1;
        end else begin
          rep_req                   <= 1'b1;
          rep_run                   <= '0;
          rep_run.mask[rep_cur]     <= 1'b1;
          rep_run.builtin           <= 1'b1;
          rep_run.phys              <= ($urandom_range(0, 2) == 0);
          rep_run.addr_hi           <= '1;
          rep_cmp_mask              <= MAX_PWIDTH'({$urandom(), $urandom(), $urandom()});
        end
      end
      if (rep_req && rep_ack) begin
        rep_req       <= 1'b0;
        rep_wait_done <= 1'b1;
        rep_runs      <= rep_runs + 1;
      end
      if (rep_wait_done && march_done) begin
        rep_wait_done <= 1'b0;
        if (rep_steps <= 1) begin
          rep_busy             <= 1'b0;
          rep_pending[rep_cur] <= 1'b0;
        end else begin
          rep_steps <= rep_steps - 1;
          rep_gap   <= $urandom_range(0, 7);
        end
      end
    end
  end

  // transparent tester stand-in: starts on history macros that are neither held nor in a run
  // and leaves at a random word boundary
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_busy <= '0;
    end else begin
      for (int unsigned m = 0; m < NH; m++) begin
        if (tt_busy[m]) begin
          if ($urandom_range(0, 3) == 0) tt_busy[m] <= 1'b0;
        end else if (mem_ready && !hold_mask[m] && !(march_busy && engine_run.mask[m]) &&
                     !(march_start && march_run.mask[m]) && $urandom_range(0, 99) < tt_pct) begin
          tt_busy[m] <= 1'b1;
        end
      end
    end
  end

  // sweep stand-in: a TARGET_GO moves the tester to its macro after a few cycles and cuts the
  // pass in progress short; a pass that ends pulses pass_evt on its macro, then the tester moves
  // on. Directed cases drive the outputs themselves with tt_manual.
  logic tt_manual;
  logic tt_freeze;
  int unsigned tt_pass_min;
  int unsigned tt_pass_max;
  logic [4:0] sw_target;
  logic [4:0] tt_goal;
  int unsigned tt_hop;
  int unsigned tt_left;
  logic tt_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_active         <= 1'b0;
      tt_macro          <= '0;
      tt_pass_evt       <= 1'b0;
      tt_target_pending <= 1'b0;
      tt_goal           <= '0;
      tt_hop            <= 0;
      tt_left           <= 0;
      tt_next           <= 1'b0;
    end else if (!tt_manual) begin
      logic run_en;
      logic go;
      run_en = tt_sweep && mem_ready;
      go     = run_en && (sw_target_go || ecc_target_go);
      tt_pass_evt <= 1'b0;
      tt_active   <= run_en;
      if (go) begin
        tt_target_pending <= 1'b1;
        tt_goal           <= sw_target_go ? sw_target : ecc_target;
        tt_hop            <= $urandom_range(0, 3);
      end else if (!run_en) begin
        tt_target_pending <= 1'b0;
      end
      if (!run_en) begin
        tt_left <= 0;
        tt_next <= 1'b0;
      end else if (tt_target_pending && !go) begin
        if (tt_hop == 0) begin
          tt_target_pending <= 1'b0;
          tt_macro          <= tt_goal;
          tt_left           <= $urandom_range(tt_pass_min, tt_pass_max);
          tt_next           <= 1'b0;
        end else begin
          tt_hop <= tt_hop - 1;
        end
      end else if (tt_next) begin
        tt_next  <= 1'b0;
        tt_macro <= (32'(tt_macro) >= NH - 1) ? '0 : tt_macro + 1'b1;
        tt_left  <= $urandom_range(tt_pass_min, tt_pass_max);
      end else if (tt_left == 0) begin
        tt_left <= $urandom_range(tt_pass_min, tt_pass_max);
      end else if (tt_left == 1) begin
        tt_pass_evt <= 1'b1;
        tt_left     <= 0;
        tt_next     <= 1'b1;
      end else if (!tt_freeze) begin
        tt_left <= tt_left - 1;
      end
    end
  end

  // job scheduler stand-in
  int unsigned js_delay_min;
  int unsigned js_delay_max;
  int unsigned js_drop_max;
  logic js_mute;
  logic js_force;
  logic js_force_ack;
  logic js_live_random;
  logic [NS-1:0] js_live;
  int unsigned js_wait;
  logic js_ack;

  always @(posedge clk) begin
    if (js_live_random) stream_live <= NS'($urandom());
    else stream_live <= js_live;
    if (js_force) begin
      js_ack <= js_force_ack;
      js_wait <= 0;
    end else if (!js_ack) begin
      if (qsc_req && !js_mute) begin
        if (js_wait >= js_delay_max) begin
          js_ack  <= 1'b1;
          js_wait <= 0;
        end else if (js_wait >= js_delay_min && $urandom_range(0, 3) == 0) begin
          js_ack  <= 1'b1;
          js_wait <= 0;
        end else begin
          js_wait <= js_wait + 1;
        end
      end else begin
        js_wait <= 0;
      end
    end else if (!qsc_req) begin
      if (js_wait >= js_drop_max || $urandom_range(0, 1) == 0) begin
        js_ack  <= 1'b0;
        js_wait <= 0;
      end else begin
        js_wait <= js_wait + 1;
      end
    end
  end

  assign qsc_ack = js_ack;

  // register file stand-in: a start write is refused unless start_ok_o
  logic want_start;
  logic drive_start;
  cmb_run_req_t drive_run;

  assign sw_start = (want_start || drive_start) && start_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_start <= 1'b0;
    end else if (random_regs) begin
      want_start  <= ($urandom_range(0, 99) < start_pct);
      sw_abort    <= ($urandom_range(0, 99) < abort_pct);
      release_mem <= ($urandom_range(0, 999) < release_pct);
      if ($urandom_range(0, 999) < lock_pct) lock <= !lock;
      sw_run      <= cmb_run_req_t'(RUN_W'({$urandom(), $urandom(), $urandom()}));
      sw_cmp_mask <= MAX_PWIDTH'({$urandom(), $urandom(), $urandom()});
      if (mem_ready) begin
        sw_run.mask             <= '0;
        sw_run.mask[NM-1:0]     <= random_mask();
      end
      for (int unsigned m = 0; m < NM; m++) begin
        ecc_ce[m] <= ($urandom_range(0, 999) < ecc_pct);
        ecc_ue[m] <= ($urandom_range(0, 9999) < ecc_pct);
      end
      sw_target_go      <= ($urandom_range(0, 99) < 2);
      sw_target         <= 5'($urandom_range(0, NH - 1));
    end
  end

  // previous-cycle copies for the checkers
  logic rep_ack_prev;
  cmb_run_req_t rep_run_prev;
  logic [MAX_PWIDTH-1:0] rep_cmp_prev;
  logic rep_busy_prev;
  logic sw_busy_prev;
  logic sw_start_prev;
  logic sw_launch_prev;
  logic wait_release_prev;

  always @(posedge clk) begin
    rep_ack_prev      <= rep_ack;
    rep_run_prev      <= rep_run;
    rep_cmp_prev      <= rep_cmp_mask;
    rep_busy_prev     <= rep_busy;
    sw_busy_prev      <= sw_busy;
    sw_start_prev     <= sw_start;
    sw_launch_prev    <= march_start && march_run.software;
    wait_release_prev <= wait_release;
  end

  // event trace for debugging, +trace=<first cycle>
  int unsigned trace_from;
  initial if (!$value$plusargs("trace=%d", trace_from)) trace_from = 32'hFFFF_FFFF;

  always @(posedge clk) begin
    if (cycle >= trace_from && cycle < trace_from + 400) begin
      $display("%0d: req %b %h/%b ack %b live %h win %h hold %h | start %b %h sw %b | take %b abort %b end %b dropped %h busy %b | rep %b/%b busy %b cur %0d wd %b pend %h | dut win %0d job %b%b%b",
               cycle, qsc_req, qsc_streams, qsc_tables, qsc_ack, stream_live, window, hold_mask,
               march_start, march_run.mask[NM-1:0], march_run.software, sw_start, sw_abort,
               sw_end, dropped, sw_busy, rep_req, rep_ack, rep_busy, rep_cur, rep_wait_done, rep_pending, u_dut.u_win.win_q,
               u_dut.u_win.job_sw_q, u_dut.u_win.job_slice_q, u_dut.u_win.job_table_q);
    end
  end

  // handshake checker: the job scheduler's view
  logic req_prev;
  logic ack_prev;
  logic ack_low_seen;
  int unsigned ack_low_run;
  logic first_req;
  logic init_met;
  logic sw_wait_prev;
  logic abort_any;
  logic [NS-1:0] rq_streams;
  logic rq_tables;
  int unsigned rq_rise;
  logic rq_acked;
  logic rq_late;
  logic rq_granted;
  int unsigned rq_grant_cycle;
  logic [NM-1:0] rq_window;
  logic rq_sw;
  logic timeout_due;
  logic stuck_due;
  logic wait_init;
  logic wait_drop;
  logic stuck_seen;
  int unsigned stuck_run;
  int unsigned stuck_events;
  int unsigned requests;
  int unsigned grants;
  int unsigned timeouts;
  logic [NS-1:0] req_log_streams[$];
  logic req_log_tables[$];
  logic req_log_granted[$];
  logic [NM-1:0] req_log_window[$];
  logic [NM-1:0] run_log_mask[$];
  logic run_log_software[$];

  // software run checker
  logic sw_active;
  logic sw_wait;
  logic [NM-1:0] sw_mask;
  cmb_run_req_t sw_run_expected;
  logic [MAX_PWIDTH-1:0] sw_cmp_expected;
  logic sw_pre;
  logic sw_launched;
  logic [NM-1:0] sw_expected_mask;
  logic [NM-1:0] dropped_expected;
  logic dropped_check;
  logic end_due;
  logic end_due_aborted;
  int unsigned end_deadline;
  int unsigned sw_since;
  logic abort_owed;
  int unsigned abort_since;
  int unsigned sw_runs;
  int unsigned sw_ends;
  int unsigned aborts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_prev     <= 1'b0;
      ack_low_seen <= 1'b0;
      ack_low_run  <= 0;
      init_met     <= 1'b0;
      sw_wait_prev <= 1'b0;
      abort_any    <= 1'b0;
      first_req    <= 1'b1;
      rq_acked     <= 1'b0;
      rq_late      <= 1'b0;
      rq_granted   <= 1'b0;
      rq_window    <= '0;
      rq_sw        <= 1'b0;
      timeout_due  <= 1'b0;
      stuck_due    <= 1'b0;
      wait_init    <= 1'b1;
      wait_drop    <= 1'b0;
      stuck_seen   <= 1'b0;
      stuck_run    <= 0;
      sw_active    <= 1'b0;
      sw_wait      <= 1'b0;
      sw_launched  <= 1'b0;
      dropped_check <= 1'b0;
      end_due      <= 1'b0;
      abort_owed   <= 1'b0;
    end else begin
      req_prev <= qsc_req;
      ack_prev <= qsc_ack;
      ack_low_run <= qsc_ack ? 0 : ack_low_run + 1;
      if (!qsc_ack && ack_low_run + 1 >= ((qsc_timeout == 0) ? 1 : qsc_timeout)) init_met <= 1'b1;
      sw_wait_prev <= sw_wait && !(qsc_req && !req_prev);
      if (!qsc_req && !qsc_ack) ack_low_seen <= 1'b1;

      // the request and its fields
      if (qsc_req && !req_prev) begin
        if (!mem_ready) begin
          $error("quiesce request before mem_ready");
          errors++;
        end
        if (qsc_ack || !ack_low_seen) begin
          $error("request raised before the acknowledge was seen low");
          errors++;
        end
        if (first_req && !init_met) begin
          $error("first request after reset after only %0d low cycles", ack_low_run);
          errors++;
        end
        first_req    <= 1'b0;
        ack_low_seen <= 1'b0;
        rq_streams   <= qsc_streams;
        rq_tables    <= qsc_tables;
        rq_rise      <= cycle;
        rq_acked     <= 1'b0;
        rq_late      <= 1'b0;
        rq_granted   <= 1'b0;
        rq_window    <= '0;
        requests     <= requests + 1;
        req_log_streams.push_back(qsc_streams);
        req_log_tables.push_back(qsc_tables);
        // a waiting software run goes first
        rq_sw <= sw_wait_prev;
        if (sw_wait_prev) begin
          sw_wait <= 1'b0;
          if (qsc_streams != mask_streams(sw_mask) || qsc_tables != mask_tables(sw_mask)) begin
            $error("request %h/%b is not the software run's %h", qsc_streams, qsc_tables, sw_mask);
            errors++;
          end
        end else if (!((qsc_tables && qsc_streams == '0) ||
                       (!qsc_tables && $onehot(qsc_streams)))) begin
          $error("request of groups %h/%b for no software run", qsc_streams, qsc_tables);
          errors++;
        end
        if ((qsc_streams >> NSTR) != '0) begin
          $error("request of a missing stream %h", qsc_streams);
          errors++;
        end
      end
      if (qsc_req && req_prev && (qsc_streams != rq_streams || qsc_tables != rq_tables)) begin
        $error("request fields changed while requested");
        errors++;
      end
      if (qsc_req && qsc_ack && !rq_acked) begin
        rq_acked <= 1'b1;
        if (!rq_late && (qsc_timeout == 0 || cycle - rq_rise <= qsc_timeout)) begin
          logic [NM-1:0] live_macros;
          live_macros    = group_macros(stream_live, 1'b0);
          rq_granted     <= 1'b1;
          rq_grant_cycle <= cycle;
          rq_window      <= group_macros(rq_streams, rq_tables) & ~live_macros;
          grants         <= grants + 1;
          req_log_granted.push_back(1'b1);
          req_log_window.push_back(group_macros(rq_streams, rq_tables) & ~live_macros);
          if (rq_sw && sw_active && !sw_abort && !end_due) begin
            sw_expected_mask <= sw_mask & ~live_macros & group_macros(rq_streams, rq_tables);
            dropped_expected <= sw_mask & ~(group_macros(rq_streams, rq_tables) & ~live_macros);
            dropped_check    <= 1'b1;
            if ((sw_mask & ~live_macros) == '0) begin
              end_due         <= 1'b1;
              end_due_aborted <= 1'b0;
              end_deadline    <= cycle + 3;
            end
          end
        end else begin
          req_log_granted.push_back(1'b0);
          req_log_window.push_back('0);
        end
      end
      // waits for the acknowledge to fall: after reset or an acknowledge without a request, until
      // it has been low long enough, and after a drop, until it is low
      begin
        logic drop_now;
        logic waiting;
        logic init_exit;
        logic stuck;
        drop_now  = wait_drop || (!qsc_req && req_prev);
        waiting   = drop_now || wait_init;
        init_exit = !qsc_ack && ack_low_run + 1 >= ((qsc_timeout == 0) ? 1 : qsc_timeout);
        stuck     = waiting && qsc_ack && qsc_timeout != 0 && stuck_run >= qsc_timeout &&
            !stuck_seen;
        wait_drop  <= drop_now && qsc_ack;
        wait_init  <= wait_init ? !init_exit : (!waiting && !qsc_req && qsc_ack);
        if (!waiting || !qsc_ack) stuck_run <= 0;
        else if (stuck_run < 32'hFFFF) stuck_run <= stuck_run + 1;
        stuck_seen <= waiting && (stuck_seen || stuck);
        stuck_due  <= stuck;
        timeout_due <= stuck || (qsc_req && !rq_acked && !qsc_ack && qsc_timeout != 0 &&
                                 (cycle - rq_rise == qsc_timeout));
      end
      // a stuck acknowledge ends a run that waits for its window
      if (stuck_due) begin
        stuck_events <= stuck_events + 1;
        if (sw_wait && sw_active && !end_due) begin
          end_due         <= 1'b1;
          end_due_aborted <= 1'b1;
          end_deadline    <= cycle + 2;
          sw_wait         <= 1'b0;
        end
      end
      if (qsc_timeout_evt != timeout_due) begin
        $error("time-out event %0b, expected %0b", qsc_timeout_evt, timeout_due);
        errors++;
      end
      if (timeout_due) begin
        timeouts <= timeouts + 1;
        if (!stuck_due) rq_late <= 1'b1;
        if (rq_sw && sw_active && !end_due && !stuck_due) begin
          end_due         <= 1'b1;
          end_due_aborted <= 1'b1;
          end_deadline    <= cycle + 2;
        end
      end
      if (!qsc_req && req_prev) begin
        if (!rq_acked) begin
          $error("request withdrawn before its acknowledge");
          errors++;
        end
        rq_granted <= 1'b0;
        rq_window  <= '0;
        rq_sw      <= 1'b0;
      end

      // runs after mem_ready only inside a granted window, never on a live stream
      if (march_start) begin
        run_log_mask.push_back(march_run.mask[NM-1:0]);
        run_log_software.push_back(march_run.software);
      end
      if (mem_ready && march_start) begin
        if (!rq_granted || !qsc_req || (march_run.mask[NM-1:0] & ~rq_window) != '0) begin
          $error("run %h outside the window %h (granted %0b)", march_run.mask, rq_window,
                 rq_granted);
          errors++;
        end
      end
      if (mem_ready && (window & ~rq_window) != '0) begin
        $error("window_o %h outside the granted window %h", window, rq_window);
        errors++;
      end
      if (mem_ready && rq_granted && qsc_req && cycle > rq_grant_cycle + 1 &&
          (rq_window & ~hold_mask) != '0) begin
        $error("window %h not held from the tester (%h)", rq_window, hold_mask);
        errors++;
      end
      if (march_start && (march_run.mask[NM-1:0] & tt_busy) != '0) begin
        $error("run %h launched on macros under transparent test %h", march_run.mask, tt_busy);
        errors++;
      end
      if (march_start && (march_busy || ana_busy)) begin
        $error("start while the engine or the analyzer is busy");
        errors++;
      end

      // repair requests only inside the window
      if (rep_ack) begin
        if (!rep_req) begin
          $error("repair acknowledge without a request");
          errors++;
        end
        if ((rep_run.mask[NM-1:0] & ~window) != '0) begin
          $error("repair run %h taken outside the window %h", rep_run.mask, window);
          errors++;
        end
        if (march_busy || ana_busy) begin
          $error("repair run taken while the engine or the analyzer is busy");
          errors++;
        end
      end
      if (rep_busy && !rogue && !window[rep_cur] && rep_busy_prev) begin
        $error("window closed on macro %0d while its repair is carried out", rep_cur);
        errors++;
      end
      if (march_start && rep_ack_prev && (march_run != rep_run_prev ||
                                          march_cmp_mask != rep_cmp_prev)) begin
        $error("repair run not passed through");
        errors++;
      end

      // software runs
      if (sw_start) begin
        sw_active       <= 1'b1;
        sw_mask         <= sw_run.mask[NM-1:0];
        sw_run_expected <= sw_run;
        sw_run_expected.software <= 1'b1;
        sw_cmp_expected <= sw_cmp_mask;
        sw_pre          <= !mem_ready;
        sw_wait         <= mem_ready;
        sw_since        <= cycle;
        sw_runs         <= sw_runs + 1;
        abort_owed      <= 1'b0;
        abort_any       <= 1'b0;
        if (!mem_ready) sw_expected_mask <= sw_run.mask[NM-1:0];
      end
      if (sw_start && sw_active) begin
        $error("start accepted while a software run is active");
        errors++;
      end
      if (march_start && march_run.software) begin
        cmb_run_req_t expected;
        expected = sw_run_expected;
        expected.mask = '0;
        expected.mask[NM-1:0] = sw_expected_mask;
        if (sw_pre) expected = sw_run_expected;
        if (march_run != expected || march_cmp_mask != sw_cmp_expected) begin
          $error("software run %h, expected %h", march_run, expected);
          errors++;
        end
        if (!sw_active || sw_launched) begin
          $error("software launch without a waiting run");
          errors++;
        end
        sw_launched <= 1'b1;
        if (abort_owed) abort_since <= cycle;
      end
      if (dropped_check && sw_active && cycle > rq_grant_cycle + 1) begin
        dropped_check <= 1'b0;
        if (dropped != dropped_expected) begin
          $error("dropped %h, expected %h", dropped, dropped_expected);
          errors++;
        end
      end
      if (sw_start_prev && dropped != '0) begin
        $error("DROPPED kept across a start");
        errors++;
      end

      // abort: before the grant the run ends at once, after it the engine is told
      if (sw_abort && sw_active && !(march_done && sw_launched) && !end_due && !sw_end) begin
        aborts <= aborts + 1;
        if (sw_wait || (qsc_req && !req_prev && sw_wait_prev) || (rq_sw && qsc_req && !rq_acked) ||
            (rq_sw && qsc_req && qsc_ack && !rq_acked)) begin
          end_due         <= 1'b1;
          end_due_aborted <= 1'b1;
          end_deadline    <= cycle + 2;
          sw_wait         <= 1'b0;
          rq_sw           <= 1'b0;
        end else begin
          abort_any <= 1'b1;
          if (!abort_owed) begin
            abort_owed  <= 1'b1;
            abort_since <= cycle;
          end
        end
      end else if (sw_abort && sw_active && end_due && !end_due_aborted &&
                   cycle == rq_grant_cycle + 1) begin
        end_due_aborted <= 1'b1;
      end
      if (march_abort) begin
        abort_owed <= 1'b0;
        if (!sw_launched || !abort_any) begin
          $error("abort forwarded without an aborted software run");
          errors++;
        end
      end
      if (abort_owed && sw_launched && !march_done && cycle > abort_since + 3) begin
        $error("software abort not forwarded");
        errors++;
        abort_owed <= 1'b0;
      end

      // run ends
      if (sw_end) begin
        sw_ends <= sw_ends + 1;
        if (!end_due) begin
          $error("software run ended without a launch unexpectedly");
          errors++;
        end else if (sw_end_aborted != end_due_aborted || !sw_empty) begin
          $error("run end aborted %0b empty %0b, expected aborted %0b", sw_end_aborted, sw_empty,
                 end_due_aborted);
          errors++;
        end
        end_due    <= 1'b0;
        abort_owed <= 1'b0;
        sw_active  <= 1'b0;
        sw_wait    <= 1'b0;
      end else if (end_due && cycle > end_deadline) begin
        $error("software run did not end at once");
        errors++;
        end_due <= 1'b0;
      end
      if (march_done && march_software) begin
        if (!sw_launched) begin
          $error("software done without a launch");
          errors++;
        end
        sw_launched <= 1'b0;
        sw_active   <= 1'b0;
        abort_owed  <= 1'b0;
      end
      if (sw_busy != sw_active) begin
        $error("sw_busy %0b, expected %0b", sw_busy, sw_active);
        errors++;
      end
      if (sw_active && cycle - sw_since > SW_RUN_LIMIT) begin
        $error("software run never ended");
        errors++;
        sw_since <= cycle;
      end
      if (sw_launch_prev && (sw_empty || sw_end_aborted)) begin
        $error("empty-run flags kept after a launch");
        errors++;
      end
    end
  end

  // ecc reference model
  logic [NM-1:0][7:0] cnt_model;
  logic [NM-1:0] trig_model;
  logic [NM-1:0] serve_model;
  logic table_run;
  logic [NM-1:0] eligible_prev;
  logic evt_model;
  int unsigned last_served;
  int unsigned ecc_stall;
  int unsigned ecc_goes;
  int unsigned ecc_events;
  int unsigned go_log[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_model     <= '0;
      trig_model    <= '0;
      serve_model   <= '0;
      table_run     <= 1'b0;
      eligible_prev <= '0;
      evt_model     <= 1'b0;
      last_served   <= NH - 1;
      ecc_stall     <= 0;
    end else begin
      logic any;
      logic [NM-1:0][7:0] next_cnt;
      logic [NM-1:0] next_trig;
      logic [NM-1:0] events;
      logic [NM-1:0] eligible;
      logic on_triggered;
      logic table_start;
      any       = 1'b0;
      next_cnt  = cnt_model;
      next_trig = trig_model;
      events    = '0;
      for (int unsigned m = 0; m < NM; m++) eligible[m] = trig_model[m] && !rep_pending[m] && !lock;
      on_triggered = tt_active && tt_macro < NH && trig_model[tt_macro];
      if (ecc_cnt != cnt_model) begin
        $error("ecc counts %h, expected %h", ecc_cnt, cnt_model);
        errors++;
      end
      if (ecc_evt != evt_model) begin
        $error("ecc event %0b, expected %0b", ecc_evt, evt_model);
        errors++;
      end

      // the block's TARGET_GO, in rotation from the macro after the last served
      if (ecc_target_go) begin
        ecc_goes <= ecc_goes + 1;
        go_log.push_back(ecc_target);
        if (ecc_target >= NH || !trig_model[ecc_target] || rep_pending[ecc_target] || lock) begin
          $error("ecc target %0d not a served trigger", ecc_target);
          errors++;
        end else begin
          for (int unsigned k = 1; k < NH; k++) begin
            int unsigned m;
            m = (last_served + k) % NH;
            if (m == ecc_target) break;
            if (eligible_prev[m]) begin
              $error("ecc target %0d ahead of macro %0d (last served %0d)", ecc_target, m,
                     last_served);
              errors++;
            end
          end
        end
        if (!tt_sweep || !mem_ready || tt_target_pending || sw_target_go || on_triggered) begin
          $error("ecc target while the tester cannot take it");
          errors++;
        end
        last_served <= ecc_target;
      end

      // a triggered history macro is asked for within a few cycles when nothing stands in the way
      if (ecc_target_go || !tt_sweep || !mem_ready || tt_target_pending || sw_target_go ||
          on_triggered || (eligible & ((NM'(1) << NH) - 1)) == '0) begin
        ecc_stall <= 0;
      end else begin
        ecc_stall <= ecc_stall + 1;
        if (ecc_stall == 4) begin
          $error("history trigger %h not asked for", eligible);
          errors++;
        end
      end

      // a history trigger clears at the end of a pass over its macro
      if (tt_pass_evt && tt_macro < NH) next_trig[tt_macro] = 1'b0;

      // a table test or slice of the tables serves the table triggers that stood at its launch
      table_start = march_start && mem_ready && !march_run.software && !rep_ack_prev &&
          (march_run.mask[NM-1:0] & table_macros()) != '0;
      if (table_run && march_done) begin
        next_trig = next_trig & ~serve_model;
        table_run <= 1'b0;
      end
      if (table_start) table_run <= 1'b1;

      for (int unsigned m = 0; m < NM; m++) begin
        if (ecc_ce[m]) begin
          next_cnt[m] = (cnt_model[m] == 8'hFF) ? 8'hFF : cnt_model[m] + 1;
          if (ecc_thresh != 0 && next_cnt[m] >= ecc_thresh) begin
            next_cnt[m] = 0;
            events[m]   = 1'b1;
          end
        end
        if (ecc_ue[m]) events[m] = 1'b1;
      end
      any = events != '0;
      if (any) ecc_events <= ecc_events + 1;
      cnt_model   <= next_cnt;
      evt_model   <= any;
      trig_model  <= next_trig | events;
      if (table_start) serve_model <= trig_model & table_macros() & ~events;
      else serve_model <= serve_model & ~events;
      eligible_prev <= eligible;
    end
  end

  // POST and release checker
  int unsigned position;
  int unsigned waves;
  int unsigned wave_ref;
  logic wave_due;
  logic fail_any;
  logic last_wave_done;
  int unsigned busy_ref;
  int unsigned done_events;
  int unsigned released_at;
  logic released;
  logic fuse_done_prev;
  logic mem_ready_prev;
  logic ready_prev_low;
  logic start_prev;
  int unsigned post_cycles;
  logic [NM-1:0] covered;
  int unsigned post_repairs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position       <= 0;
      waves          <= 0;
      wave_ref       <= 0;
      wave_due       <= 1'b0;
      fail_any       <= 1'b0;
      last_wave_done <= 1'b0;
      busy_ref       <= 0;
      done_events    <= 0;
      released       <= 1'b0;
      released_at    <= 0;
      fuse_done_prev <= 1'b0;
      mem_ready_prev <= 1'b0;
      ready_prev_low <= 1'b1;
      start_prev     <= 1'b0;
      covered        <= '0;
      post_cycles    <= 0;
      post_repairs   <= 0;
    end else begin
      logic busy_now;
      fuse_done_prev <= fuse_done;
      mem_ready_prev <= mem_ready;
      ready_prev_low <= !(mem_ready || wait_release);
      start_prev     <= sw_start;

      // POST opens when the fuse load ends
      if (fuse_done && !fuse_done_prev && post_en) begin
        wave_due <= 1'b1;
        wave_ref <= cycle;
      end

      if (march_start && post_busy && !rep_ack_prev) begin
        if (!wave_due) begin
          $error("unexpected March start at cycle %0d", cycle);
          errors++;
        end else begin
          cmb_run_req_t expected;
          int unsigned  count;
          count    = effective_budget(budget);
          expected = '0;
          for (int unsigned k = position; k < position + count && k < NM; k++) begin
            expected.mask[order[k]] = 1'b1;
          end
          expected.builtin = 1'b1;
          expected.addr_hi = '1;
          if (march_run != expected || march_cmp_mask != '0) begin
            $error("wave %0d: run %h, expected %h", waves, march_run, expected);
            errors++;
          end
          if (cycle - wave_ref > GAP_MAX) begin
            $error("wave %0d started %0d cycles late", waves, cycle - wave_ref);
            errors++;
          end
          covered  <= covered | march_run.mask[NM-1:0];
          position <= (position + count > NM) ? NM : position + count;
          waves    <= waves + 1;
          wave_due <= 1'b0;
        end
      end
      if (march_start && post_busy && rep_ack_prev) begin
        post_repairs <= post_repairs + 1;
        if (!last_wave_done) begin
          $error("repair run during the POST waves");
          errors++;
        end
      end
      if (wave_due && ((march_busy && !march_done) || ana_busy)) wave_ref <= cycle;
      if (wave_due && !march_start && cycle - wave_ref > GAP_MAX + 2 && !march_busy && !ana_busy)
      begin
        $error("wave %0d not started", waves);
        errors++;
        wave_due <= 1'b0;
      end

      // wave ends
      if (march_done && post_busy && !last_wave_done) begin
        fail_any <= fail_any || march_fail;
        if (position >= NM) begin
          last_wave_done <= 1'b1;
        end else begin
          wave_due <= 1'b1;
          wave_ref <= cycle;
        end
      end

      // the window covers every macro during the POST repairs and none during the waves
      if (post_en && post_busy && fuse_done) begin
        if (!last_wave_done && window != '0) begin
          $error("window open during the POST waves");
          errors++;
        end
      end

      // last cycle with anything left for the end of POST or for the release
      busy_now = ana_busy || march_busy || rep_busy || rep_req || rep_pending != '0 ||
          ana_we != '0 || sw_busy || (post_en && !last_wave_done);
      if (busy_now) busy_ref <= cycle;

      // release
      if (release_mem && wait_release && !released) begin
        released    <= 1'b1;
        released_at <= cycle;
      end

      // end of POST or of the wait
      if (post_done_evt) begin
        done_events <= done_events + 1;
        if (done_events != 0) begin
          $error("second POST_DONE");
          errors++;
        end
        if (!mem_ready) begin
          $error("POST_DONE without mem_ready");
          errors++;
        end
        if (rep_pending != '0 || rep_busy) begin
          $error("POST_DONE with a repair pending %h or in progress", rep_pending);
          errors++;
        end
        if (post_en) begin
          if (!last_wave_done || cycle - busy_ref > SETTLE) begin
            $error("POST_DONE out of place (%0d cycles after the last activity)",
                   cycle - busy_ref);
            errors++;
          end
          if (post_fail != fail_any) begin
            $error("post_fail %0b, expected %0b", post_fail, fail_any);
            errors++;
          end
          if (covered != {NM{1'b1}}) begin
            $error("POST skipped macros %h", ~covered);
            errors++;
          end
          post_cycles <= since_reset;
        end else begin
          if (!released || (cycle - released_at > 2 && cycle - busy_ref > SETTLE)) begin
            $error("POST_DONE without a release or late");
            errors++;
          end
          if (post_fail) begin
            $error("post_fail set without POST");
            errors++;
          end
        end
      end
      if (post_en && last_wave_done && done_events == 0 && !post_done_evt &&
          cycle - busy_ref > SETTLE + 1) begin
        $error("POST_DONE missing");
        errors++;
        busy_ref <= cycle;
      end
      if (!post_en && released && done_events == 0 && !post_done_evt &&
          cycle - released_at > 2 && cycle - busy_ref > SETTLE + 1) begin
        $error("release not taken");
        errors++;
        busy_ref <= cycle;
      end
      if (mem_ready && !mem_ready_prev && !post_done_evt) begin
        $error("mem_ready rose without POST_DONE");
        errors++;
      end
      if (!mem_ready && mem_ready_prev) begin
        $error("mem_ready fell");
        errors++;
      end

      // status levels
      if (post_en) begin
        if (post_busy != (done_events == 0 && !post_done_evt)) begin
          $error("post_busy %0b at cycle %0d", post_busy, cycle);
          errors++;
        end
        if (wait_release) begin
          $error("wait_release with POST enabled");
          errors++;
        end
      end else begin
        if (post_busy != !fuse_done_prev) begin
          $error("post_busy %0b with the fuse load done %0b", post_busy, fuse_done_prev);
          errors++;
        end
        if (wait_release != (fuse_done_prev && done_events == 0 && !post_done_evt)) begin
          $error("wait_release %0b at cycle %0d", wait_release, cycle);
          errors++;
        end
        if (wait_release && wait_release_prev && !sw_busy && !sw_busy_prev && !rep_busy &&
            rep_pending != '0 && window == '0 && !sw_start_prev) begin
          $error("pending repair kept out of the window while waiting for the release");
          errors++;
        end
      end

      if (wait_release && sw_busy && !rep_busy && window != '0) begin
        $error("window open to repairs while a software run waits or runs");
        errors++;
      end

      // start_ok must follow the run and POST state
      if (start_ok && (!fuse_done || post_busy || sw_busy)) begin
        $error("start_ok while a start must be refused");
        errors++;
      end
      if (!start_ok && (mem_ready || wait_release) && !sw_busy && !sw_busy_prev &&
          !sw_start && !start_prev && !ready_prev_low) begin
        $error("start_ok low while idle at cycle %0d", cycle);
        errors++;
      end
    end
  end

  // stimulus helpers
  task automatic clear_queues();
    req_log_streams.delete();
    req_log_tables.delete();
    req_log_granted.delete();
    req_log_window.delete();
    run_log_mask.delete();
    run_log_software.delete();
  endtask

  task automatic defaults();
    real_length     = 1'b0;
    budget_changes  = 1'b0;
    fail_pct        = 0;
    start_pct       = 0;
    abort_pct       = 0;
    release_pct     = 0;
    fuse_delay      = NM * 4;
    ana_delay_max   = 16;
    pend_pct        = 0;
    tt_pct          = 0;
    ecc_pct         = 0;
    lock_pct        = 0;
    random_regs     = 1'b0;
    pend_plan       = '0;
    pend_inject     = '0;
    rogue           = 1'b0;
    rogue_macro     = 0;
    js_delay_min    = 1;
    js_delay_max    = 8;
    js_drop_max     = 4;
    js_mute         = 1'b0;
    js_force        = 1'b0;
    js_force_ack    = 1'b0;
    js_live_random  = 1'b0;
    js_live         = '0;
    drive_start     = 1'b0;
    sw_abort        = 1'b0;
    release_mem     = 1'b0;
    lock            = 1'b0;
    qsc_timeout     = 16'd32;
    slice_period    = '0;
    slice_period_we = 1'b0;
    ecc_ce          = '0;
    ecc_ue          = '0;
    ecc_thresh      = 8'd16;
    tt_sweep        = 1'b0;
    tt_target_pending = 1'b0;
    sw_target_go    = 1'b0;
    sw_target       = '0;
    tt_manual       = 1'b0;
    tt_freeze       = 1'b0;
    tt_pass_min     = 4;
    tt_pass_max     = 24;
    sw_run          = '0;
    sw_cmp_mask     = '0;
  endtask

  task automatic reset_dut(input logic enable, input int unsigned budget_value);
    rst_n   = 1'b0;
    post_en = enable;
    budget  = BUDGET_W'(budget_value);
    repeat (3) @(posedge clk);
    if (march_start || mem_ready || post_done_evt || wait_release || sw_busy || start_ok ||
        qsc_req || window != '0 || sw_end || rep_ack) begin
      $error("outputs not at reset values during reset");
      errors++;
    end
    clear_queues();
    requests   = 0;
    grants     = 0;
    timeouts   = 0;
    sw_runs    = 0;
    sw_ends    = 0;
    aborts     = 0;
    rep_runs   = 0;
    ecc_goes   = 0;
    ecc_events = 0;
    stuck_events = 0;
    go_log.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_done(input string name, input int unsigned limit);
    while (done_events == 0 && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (done_events == 0) begin
      $error("%s: POST or release never ended", name);
      errors++;
    end
  endtask

  // reset, release at once and wait for mem_ready
  task automatic ready_fast(input string name);
    reset_dut(1'b0, 1);
    wait (wait_release);
    @(negedge clk);
    release_mem = 1'b1;
    @(negedge clk);
    release_mem = 1'b0;
    wait_done(name, 200);
  endtask

  task automatic start_run(input logic [NM-1:0] mask);
    int unsigned limit;
    limit = 5000;
    while (!start_ok && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    sw_run               = '0;
    sw_run.mask[NM-1:0]  = mask;
    sw_run.addr_hi       = '1;
    sw_run.builtin       = 1'b1;
    sw_cmp_mask          = MAX_PWIDTH'({$urandom(), $urandom(), $urandom()});
    drive_start          = 1'b1;
    @(negedge clk);
    drive_start = 1'b0;
  endtask

  task automatic wait_idle(input int unsigned limit);
    while ((sw_busy || qsc_req || qsc_ack || march_busy || ana_busy || rep_busy) && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic check(input logic ok, input string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic pulse_ce(input int unsigned m, input int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      ecc_ce[m] = 1'b1;
      @(negedge clk);
      ecc_ce[m] = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic pulse_ue(input int unsigned m);
    ecc_ue[m] = 1'b1;
    @(negedge clk);
    ecc_ue[m] = 1'b0;
  endtask

  // manual tester: take the block's next TARGET_GO as the tester would, a cycle later, and move
  // onto its macro
  task automatic take_target(output int unsigned target, input int unsigned limit);
    target = NM;
    // let a change made at this edge reach the block first
    #1;
    while (!ecc_target_go && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (!ecc_target_go) return;
    target = ecc_target;
    @(negedge clk);
    tt_target_pending = 1'b1;
    repeat (2) @(negedge clk);
    tt_target_pending = 1'b0;
    tt_macro          = 5'(target);
    tt_active         = 1'b1;
  endtask

  task automatic pass_end();
    tt_pass_evt = 1'b1;
    @(negedge clk);
    tt_pass_evt = 1'b0;
  endtask

  // cases
  task automatic case_post(input string name, input logic full_length, input int unsigned budget_value,
                           input int unsigned pend_count);
    defaults();
    real_length = full_length;
    for (int unsigned k = 0; k < pend_count; k++) pend_plan[$urandom_range(0, NM - 1)] = 1'b1;
    reset_dut(1'b1, budget_value);
    wait_done(name, 200000);
    repeat (10) @(posedge clk);
    $display("%s: %0d waves, %0d repair runs, post_fail %0b, done at cycle %0d", name, waves,
             post_repairs, post_fail, post_cycles);
  endtask

  task automatic case_release_repairs();
    logic [NM-1:0] target;
    defaults();
    reset_dut(1'b0, 1);
    wait (wait_release);
    repeat (2) @(negedge clk);
    check(window == '1, "window not open while waiting for the release");
    // a software run finds a repair, RELEASE is written while it is carried out
    target    = '0;
    target[0] = 1'b1;
    target[NM-1] = 1'b1;
    pend_plan = target;
    start_run(target);
    while (!rep_busy) @(negedge clk);
    release_mem = 1'b1;
    @(negedge clk);
    release_mem = 1'b0;
    check(!mem_ready, "release taken during a repair");
    wait_done("release after repairs", 5000);
    check(rep_pending == '0 && !rep_busy, "release taken with a repair left");
    check(rep_runs >= 2, "repairs not carried out before the release");
    // a pending repair outside a software run is carried out at once
    reset_dut(1'b0, 1);
    wait (wait_release);
    @(negedge clk);
    pend_inject[NH] = 1'b1;
    @(negedge clk);
    pend_inject = '0;
    for (int k = 0; k < 200 && rep_pending != '0; k++) @(negedge clk);
    check(rep_pending == '0, "pending repair not carried out while waiting for the release");
    // RELEASE during a software run waits for its end
    start_run(NM'(1) << (NM - 1));
    release_mem = 1'b1;
    @(negedge clk);
    release_mem = 1'b0;
    check(!mem_ready, "release taken during a software run");
    wait_done("release after a run", 5000);
    // a START accepted while a repair runs is launched when it ends, ahead of the next repair
    defaults();
    ana_delay_max = 0;
    reset_dut(1'b0, 1);
    wait (wait_release);
    @(negedge clk);
    pend_inject[0]    = 1'b1;
    pend_inject[NM-1] = 1'b1;
    @(negedge clk);
    pend_inject = '0;
    while (!rep_busy) @(negedge clk);
    start_run(NM'(1) << 1);
    begin
      int unsigned fell;
      int unsigned launched;
      int unsigned first;
      first    = rep_cur;
      fell     = 0;
      launched = 0;
      for (int k = 0; k < 5000 && launched == 0; k++) begin
        @(negedge clk);
        if (!rep_busy && fell == 0) fell = cycle;
        if (rep_busy && fell != 0) begin
          $error("second repair started before the waiting run");
          errors++;
          fell = cycle;
        end
        if (march_start && march_run.software) launched = cycle;
      end
      check(launched != 0 && fell != 0 && launched - fell <= 8,
            $sformatf("run launched %0d cycles after the repair ended", launched - fell));
      check(rep_pending == (NM'(1) << ((first == 0) ? NM - 1 : 0)),
            "other pending repair not kept for after the run");
    end
    release_mem = 1'b1;
    @(negedge clk);
    release_mem = 1'b0;
    wait_done("release after a run and a repair", 5000);
    check(rep_pending == '0, "repair after the run not carried out");
    $display("release with repairs: %0d repair runs", rep_runs);
  endtask

  task automatic case_dropped();
    logic [NM-1:0] mask;
    defaults();
    ready_fast("dropped");
    // a live stream is dropped from the run
    mask       = '0;
    mask[0]    = 1'b1;
    mask[NH]   = 1'b1;
    if (NSTR > 1) mask[2] = 1'b1;
    js_live    = '0;
    js_live[0] = 1'b1;
    clear_queues();
    start_run(mask);
    wait_idle(2000);
    check(req_log_streams.size() == 1, "one request for the software run");
    check(req_log_granted.size() == 1 && req_log_granted[0], "the software request granted");
    check(run_log_mask.size() == 1 && run_log_mask[0] == (mask & ~stream_macros(0)),
          "run not on the macros left");
    check(dropped == (mask & stream_macros(0)), "DROPPED not the live stream's macros");
    check(!sw_empty, "run with macros left reported empty");
    // every macro live
    mask    = '0;
    mask[1] = 1'b1;
    clear_queues();
    start_run(mask);
    wait_idle(2000);
    check(run_log_mask.size() == 0, "run launched with every macro dropped");
    check(sw_ends == 1 && sw_empty && !sw_end_aborted, "empty run not ended as empty");
    check(dropped == mask, "DROPPED of the empty run");
    // the next launch clears the empty flags
    js_live = '0;
    start_run(mask);
    wait_idle(2000);
    check(!sw_empty && !sw_end_aborted, "empty flags kept after a launch");
    check(dropped == '0, "DROPPED not cleared by START");
    $display("dropped streams: %0d requests, %0d software runs", requests, sw_runs);
  endtask

  task automatic case_abort_early();
    defaults();
    ready_fast("abort before grant");
    repeat (40) @(negedge clk);
    js_delay_min = 60;
    js_delay_max = 60;
    qsc_timeout  = 16'd500;
    clear_queues();
    start_run(NM'(1));
    for (int k = 0; k < 200 && !qsc_req; k++) @(negedge clk);
    repeat (5) @(negedge clk);
    check(qsc_req && !qsc_ack, "request not waiting for its acknowledge");
    sw_abort = 1'b1;
    @(negedge clk);
    sw_abort = 1'b0;
    repeat (3) @(negedge clk);
    check(!sw_busy && sw_empty && sw_end_aborted, "abort before the grant did not end the run");
    check(qsc_req, "request withdrawn before its acknowledge");
    wait_idle(2000);
    check(run_log_mask.size() == 0, "run launched after an abort before the grant");
    // abort while another window is open: the run never requests
    js_delay_min = 1;
    js_delay_max = 4;
    pend_inject[NH] = 1'b1;
    @(negedge clk);
    pend_inject = '0;
    while (!(qsc_req && qsc_ack)) @(negedge clk);
    clear_queues();
    start_run(NM'(1));
    sw_abort = 1'b1;
    @(negedge clk);
    sw_abort = 1'b0;
    wait_idle(2000);
    check(req_log_streams.size() == 0, "request raised for a run aborted while waiting");
    check(sw_end_aborted, "run aborted while waiting not reported aborted");
    $display("abort before grant: %0d ends", sw_ends);
  endtask

  task automatic case_timeout();
    defaults();
    ready_fast("time-out");
    qsc_timeout = 16'd20;
    js_mute     = 1'b1;
    clear_queues();
    start_run(NM'(1));
    repeat (30) @(negedge clk);
    check(timeouts == 1, "time-out not raised");
    check(!sw_busy && sw_end_aborted && sw_empty, "timed-out run not ended aborted");
    check(qsc_req, "request withdrawn after the time-out");
    // a late acknowledge releases the grant unused
    repeat (20) @(negedge clk);
    js_mute = 1'b0;
    wait_idle(2000);
    check(run_log_mask.size() == 0, "late grant used");
    check(req_log_granted.size() == 1 && !req_log_granted[0], "late acknowledge taken as a grant");
    // an acknowledge in the cycle the time-out expires is a grant
    js_delay_min = 19;
    js_delay_max = 19;
    clear_queues();
    start_run(NM'(1) << (NM - 1));
    wait_idle(2000);
    check(timeouts == 1, "acknowledge at the expiry counted as a time-out");
    check(run_log_mask.size() == 1, "acknowledge at the expiry not a grant");
    js_delay_min = 20;
    js_delay_max = 20;
    clear_queues();
    start_run(NM'(1) << (NM - 1));
    wait_idle(2000);
    check(timeouts == 2 && run_log_mask.size() == 0, "acknowledge after the expiry used");
    $display("time-out: %0d time-outs", timeouts);
  endtask

  task automatic case_ack_after_reset();
    defaults();
    // long enough that the acknowledge held from reset is not reported as stuck
    qsc_timeout  = 16'd200;
    js_force     = 1'b1;
    js_force_ack = 1'b1;
    ready_fast("ack after reset");
    start_run(NM'(1));
    repeat (30) @(negedge clk);
    check(!qsc_req, "request raised while the acknowledge is high");
    // a short low spell is not enough
    js_force_ack = 1'b0;
    repeat (10) @(negedge clk);
    js_force_ack = 1'b1;
    repeat (5) @(negedge clk);
    js_force_ack = 1'b0;
    repeat (30) @(negedge clk);
    check(!qsc_req, "request raised before the acknowledge was low long enough");
    js_force = 1'b0;
    wait_idle(3000);
    check(requests == 1 && sw_runs == 1 && !sw_busy, "run not served after the wait");
    $display("ack before any request: %0d requests", requests);
  endtask

  task automatic case_reset_mid();
    defaults();
    qsc_timeout  = 16'd24;
    ready_fast("reset mid-handshake");
    js_delay_min = 1;
    js_delay_max = 1;
    start_run(NM'(1) << (NM - 1));
    while (!(qsc_req && qsc_ack && march_busy)) @(negedge clk);
    js_force     = 1'b1;
    js_force_ack = 1'b1;
    rst_n        = 1'b0;
    #1;
    check(!qsc_req && window == '0 && !march_start, "handshake kept across reset");
    @(negedge clk);
    rst_n = 1'b1;
    wait (wait_release);
    @(negedge clk);
    release_mem = 1'b1;
    @(negedge clk);
    release_mem = 1'b0;
    wait_done("reset mid-handshake", 200);
    start_run(NM'(1) << (NM - 1));
    repeat (20) @(negedge clk);
    check(!qsc_req, "request raised under the old acknowledge");
    js_force = 1'b0;
    wait_idle(3000);
    check(!sw_busy && requests >= 1, "run not served after the reset");
    $display("reset mid-handshake: done");
  endtask

  task automatic case_slices();
    int unsigned expect_group;
    logic [NS-1:0] live;
    defaults();
    ready_fast("slices");
    live            = NS'($urandom());
    js_live         = live;
    js_delay_max    = 3;
    slice_period    = 24'd150;
    slice_period_we = 1'b1;
    @(negedge clk);
    slice_period_we = 1'b0;
    clear_queues();
    repeat (150 * (2 * NSTR + 3)) @(negedge clk);
    slice_period = '0;
    wait_idle(2000);
    repeat (20) @(negedge clk);
    wait_idle(2000);
    check(req_log_streams.size() >= 2 * NSTR + 2, "slices not requested every period");
    check(req_log_window.size() == req_log_streams.size(), "slice requests left unanswered");
    expect_group = 0;
    for (int unsigned k = 0; k < req_log_window.size(); k++) begin
      logic [NS-1:0] streams;
      logic tables;
      logic [NM-1:0] expected_window;
      streams = (expect_group == 0) ? '0 : NS'(1) << (expect_group - 1);
      tables  = (expect_group == 0);
      if (req_log_streams[k] != streams || req_log_tables[k] != tables) begin
        $error("slice %0d requested %h/%b, expected group %0d", k, req_log_streams[k],
               req_log_tables[k], expect_group);
        errors++;
      end
      expected_window = group_macros(streams, tables) & ~group_macros(live, 1'b0);
      if (req_log_window[k] != expected_window) begin
        $error("slice %0d window %h, expected %h", k, req_log_window[k], expected_window);
        errors++;
      end
      expect_group = (expect_group == NSTR) ? 0 : expect_group + 1;
    end
    for (int unsigned k = 0; k < run_log_mask.size(); k++) begin
      if (run_log_software[k]) begin
        $error("software run during slices");
        errors++;
      end
    end
    $display("slices: %0d requests, %0d runs, live %h", req_log_streams.size(),
             run_log_mask.size(), live);
  endtask

  task automatic case_lock();
    int unsigned target;
    defaults();
    ready_fast("lock");
    lock            = 1'b1;
    slice_period    = 24'd50;
    slice_period_we = 1'b1;
    @(negedge clk);
    slice_period_we = 1'b0;
    ecc_thresh      = 8'd1;
    tt_manual       = 1'b1;
    pulse_ue(NH);
    pulse_ue(0);
    tt_sweep = 1'b1;
    clear_queues();
    repeat (300) @(negedge clk);
    check(req_log_streams.size() == 0, "slice or table test requested while locked");
    check(ecc_goes == 0, "ecc target served while locked");
    // software runs and repairs still go
    start_run(NM'(1));
    wait_idle(2000);
    check(req_log_streams.size() == 1 && run_log_mask.size() == 1, "software run held by LOCK");
    pend_inject[NM-1] = 1'b1;
    @(negedge clk);
    pend_inject = '0;
    repeat (200) @(negedge clk);
    check(rep_pending == '0, "repair held by LOCK");
    clear_queues();
    lock = 1'b0;
    take_target(target, 20);
    pass_end();
    repeat (200) @(negedge clk);
    slice_period = '0;
    tt_sweep = 1'b0;
    wait_idle(2000);
    check(req_log_streams.size() >= 2, "slices not resumed after LOCK");
    check(req_log_tables.size() > 0 && req_log_tables[0] && req_log_streams[0] == '0,
          "table test not first after LOCK");
    check(ecc_goes == 1 && target == 0, "history trigger not served after LOCK");
    // a request raised before LOCK is carried out
    repeat (20) @(negedge clk);
    wait_idle(2000);
    clear_queues();
    js_delay_min    = 20;
    js_delay_max    = 20;
    slice_period    = 24'd30;
    slice_period_we = 1'b1;
    @(negedge clk);
    slice_period_we = 1'b0;
    while (req_log_streams.size() == 0) @(negedge clk);
    lock         = 1'b1;
    slice_period = '0;
    wait_idle(2000);
    repeat (100) @(negedge clk);
    check(req_log_streams.size() == 1 && run_log_mask.size() == 1 && !run_log_software[0],
          "slice raised before LOCK not carried out");
    lock = 1'b0;
    $display("lock: %0d requests after the unlock", req_log_streams.size());
  endtask

  task automatic case_ecc();
    int unsigned events_before;
    int unsigned target;
    defaults();
    ready_fast("ecc");
    tt_manual = 1'b1;
    // count, threshold, and a threshold lowered below a live count
    ecc_thresh = 8'd3;
    pulse_ce(1, 2);
    check(ecc_cnt[1] == 2 && ecc_events == 0, "count below the threshold");
    pulse_ce(1, 1);
    check(ecc_cnt[1] == 0 && ecc_events == 1, "threshold not reached");
    ecc_thresh = 8'd10;
    pulse_ce(0, 6);
    check(ecc_cnt[0] == 6 && ecc_events == 1, "count below a raised threshold");
    ecc_thresh = 8'd4;
    repeat (3) @(negedge clk);
    check(ecc_cnt[0] == 6 && ecc_events == 1, "threshold write taken as an event");
    pulse_ce(0, 1);
    check(ecc_cnt[0] == 0 && ecc_events == 2, "count above a lowered threshold did not trigger");
    // macros 0 and 1 are triggered and none was served, so macro 0 goes first
    tt_sweep = 1'b1;
    take_target(target, 20);
    check(target == 0, "first target not the first macro");
    repeat (20) @(negedge clk);
    check(ecc_goes == 1, "target asked for while the tester is on a triggered macro");
    // the target is replaced: macro 1 comes next in rotation, then macro 0 is asked for again
    tt_active = 1'b0;
    take_target(target, 20);
    check(target == 1, "rotation did not move on from the last served macro");
    pass_end();
    take_target(target, 20);
    check(target == 0, "replaced target not asked for again");
    pass_end();
    repeat (20) @(negedge clk);
    check(ecc_goes == 3, "target asked for after its pass ended");
    // a pass cut short by the sweep is asked for again
    pulse_ue(1);
    take_target(target, 20);
    check(target == 1, "new trigger not asked for");
    tt_sweep  = 1'b0;
    tt_active = 1'b0;
    repeat (10) @(negedge clk);
    check(ecc_goes == 4, "target asked for without the sweep");
    tt_sweep = 1'b1;
    take_target(target, 20);
    check(target == 1 && ecc_goes == 5, "cut pass not asked for again");
    pass_end();
    // a pass the tester makes on its own serves the trigger
    tt_target_pending = 1'b1;
    pulse_ue(0);
    tt_macro          = 5'd0;
    tt_active         = 1'b1;
    tt_target_pending = 1'b0;
    repeat (10) @(negedge clk);
    pass_end();
    repeat (10) @(negedge clk);
    check(ecc_goes == 5, "target asked for the macro under the tester");
    // a software TARGET_GO and a waiting one hold the block's
    tt_active         = 1'b0;
    tt_target_pending = 1'b1;
    pulse_ue(1);
    repeat (5) @(negedge clk);
    check(ecc_goes == 5, "ecc target while a TARGET_GO waits");
    tt_target_pending = 1'b0;
    sw_target_go = 1'b1;
    repeat (3) @(negedge clk);
    check(ecc_goes == 5, "ecc target beside a software TARGET_GO");
    sw_target_go = 1'b0;
    take_target(target, 3);
    check(ecc_goes == 6 && target == 1, "ecc target not served after a TARGET_GO");
    pass_end();
    // zero threshold counts to saturation
    ecc_thresh = 8'd0;
    events_before = ecc_events;
    for (int k = 0; k < 260; k++) begin
      ecc_ce[NM-1] = 1'b1;
      @(negedge clk);
    end
    ecc_ce[NM-1] = 1'b0;
    @(negedge clk);
    check(ecc_cnt[NM-1] == 8'hFF && ecc_events == events_before, "count does not saturate");
    // a threshold written below the saturated count fires at the next event
    ecc_thresh = 8'd200;
    pulse_ce(NM - 1, 1);
    check(ecc_cnt[NM-1] == 8'h00 && ecc_events == events_before + 1,
          "saturated count above a new threshold did not trigger");
    tt_sweep = 1'b0;
    wait_idle(3000);
    $display("ecc: %0d events, %0d targets", ecc_events, ecc_goes);
  endtask

  task automatic case_table_trigger();
    defaults();
    ready_fast("table trigger");
    ecc_thresh      = 8'd2;
    slice_period    = 24'd400;
    slice_period_we = 1'b1;
    @(negedge clk);
    slice_period_we = 1'b0;
    // let the first slice take the tables so that the rotation stands at stream 0
    while (!(qsc_req && qsc_ack)) @(negedge clk);
    wait_idle(2000);
    clear_queues();
    pulse_ce(NM - 1, 2);
    repeat (60) @(negedge clk);
    wait_idle(2000);
    check(req_log_streams.size() == 1 && req_log_tables[0] && req_log_streams[0] == '0,
          "table test not requested");
    check(run_log_mask.size() == 1 && run_log_mask[0] == table_macros(), "table test not run");
    // the trigger cleared and the rotation stands
    repeat (100) @(negedge clk);
    check(req_log_streams.size() == 1, "table test requested again");
    while (req_log_streams.size() < 2) @(negedge clk);
    check(!req_log_tables[1] && req_log_streams[1] == NS'(1),
          "table test moved the slice rotation");
    slice_period = '0;
    wait_idle(2000);
    $display("table trigger: %0d requests", req_log_streams.size());
  endtask

  task automatic case_table_serve();
    int unsigned runs;
    defaults();
    ready_fast("table serve");
    ecc_thresh  = 8'd1;
    qsc_timeout = '0;
    real_length = 1'b1;
    // a table trigger set while a slice of the tables waits for its grant is served by it
    js_mute         = 1'b1;
    slice_period    = 24'd40;
    slice_period_we = 1'b1;
    @(negedge clk);
    slice_period_we = 1'b0;
    while (!qsc_req) @(negedge clk);
    check(qsc_tables && qsc_streams == '0, "first slice not of the tables");
    slice_period = '0;
    pulse_ue(NM - 1);
    repeat (3) @(negedge clk);
    clear_queues();
    js_mute = 1'b0;
    wait_idle(30000);
    repeat (60) @(negedge clk);
    wait_idle(30000);
    check(run_log_mask.size() == 1 && run_log_mask[0] == table_macros(),
          "slice of the tables not run");
    check(req_log_streams.size() == 0, "table trigger not served by the slice of the tables");
    // triggers set after the launch of a table test stay for another one
    clear_queues();
    pulse_ue(NH);
    runs = 0;
    for (int k = 0; k < 2000 && runs == 0; k++) begin
      @(negedge clk);
      if (march_start && !march_run.software) runs++;
    end
    check(runs == 1, "table test not launched");
    @(negedge clk);
    pulse_ue(NH);
    pulse_ue(NM - 1);
    wait_idle(30000);
    repeat (60) @(negedge clk);
    wait_idle(30000);
    check(req_log_streams.size() == 2 && req_log_tables[1] && req_log_streams[1] == '0,
          "trigger set during the table test not kept");
    check(run_log_mask.size() == 2 && run_log_mask[1] == table_macros(),
          "second table test not run");
    repeat (100) @(negedge clk);
    check(req_log_streams.size() == 2, "table test repeated after its triggers were served");
    $display("table serve: %0d requests", req_log_streams.size());
  endtask

  task automatic case_ack_stuck();
    int unsigned timeouts_before;
    defaults();
    qsc_timeout = 16'd30;
    ready_fast("stuck acknowledge");
    // the acknowledge stays high after a drop: a waiting run ends, the event is raised once
    start_run(NM'(1));
    while (!(qsc_req && qsc_ack)) @(negedge clk);
    js_force     = 1'b1;
    js_force_ack = 1'b1;
    while (qsc_req) @(negedge clk);
    timeouts_before = timeouts;
    clear_queues();
    start_run(NM'(1) << (NM - 1));
    repeat (40) @(negedge clk);
    check(stuck_events == 1 && timeouts == timeouts_before + 1, "stuck acknowledge not reported");
    check(!sw_busy && sw_end_aborted && sw_empty, "waiting run not ended by the stuck acknowledge");
    // the block goes on waiting, and a run started meanwhile waits too
    start_run(NM'(1));
    repeat (100) @(negedge clk);
    check(stuck_events == 1 && sw_busy, "stuck acknowledge reported twice");
    // an abort before the request ends the run and raises none
    sw_abort = 1'b1;
    @(negedge clk);
    sw_abort = 1'b0;
    repeat (3) @(negedge clk);
    check(!sw_busy && sw_end_aborted && sw_empty, "abort of a run waiting for the handshake");
    js_force = 1'b0;
    repeat (60) @(negedge clk);
    wait_idle(2000);
    check(req_log_streams.size() == 0, "request raised for a run that ended before it");
    start_run(NM'(1));
    wait_idle(2000);
    check(req_log_streams.size() == 1 && run_log_mask.size() == 1, "run not served after the wait");
    // after reset the acknowledge is high and stays so
    js_force     = 1'b1;
    js_force_ack = 1'b1;
    reset_dut(1'b0, 1);
    repeat (60) @(negedge clk);
    check(stuck_events == 1, "acknowledge high after reset not reported");
    wait (wait_release);
    @(negedge clk);
    release_mem = 1'b1;
    @(negedge clk);
    release_mem = 1'b0;
    wait_done("stuck acknowledge after reset", 200);
    clear_queues();
    start_run(NM'(1));
    repeat (100) @(negedge clk);
    check(stuck_events == 1 && sw_busy && !qsc_req, "run not waiting for the acknowledge to fall");
    js_force = 1'b0;
    wait_idle(3000);
    check(!sw_busy && run_log_mask.size() == 1, "run not served after the acknowledge fell");
    $display("stuck acknowledge: %0d events", stuck_events);
  endtask

  task automatic case_pending_hold();
    int unsigned target;
    defaults();
    ready_fast("pending hold");
    ecc_thresh = 8'd1;
    tt_sweep   = 1'b1;
    tt_manual  = 1'b1;
    js_mute    = 1'b1;
    qsc_timeout = 16'd0;
    // a pending repair holds the history trigger; its window is held back by the job scheduler
    pend_inject[1] = 1'b1;
    @(negedge clk);
    pend_inject = '0;
    pulse_ue(1);
    repeat (50) @(negedge clk);
    check(ecc_goes == 0, "trigger served while its macro has a pending repair");
    js_mute = 1'b0;
    take_target(target, 3000);
    pass_end();
    wait_idle(2000);
    repeat (5) @(negedge clk);
    check(rep_pending == '0 && ecc_goes == 1 && target == 1, "trigger not served after the repair");
    // a table trigger waits for the repair of its macro
    tt_sweep = 1'b0;
    js_mute  = 1'b1;
    pend_inject[NH] = 1'b1;
    @(negedge clk);
    pend_inject = '0;
    clear_queues();
    pulse_ue(NH);
    repeat (20) @(negedge clk);
    js_mute = 1'b0;
    wait_idle(2000);
    repeat (30) @(negedge clk);
    wait_idle(2000);
    check(req_log_streams.size() == 2, "repair window and then the table test expected");
    check(run_log_mask.size() >= 2 && run_log_mask[run_log_mask.size()-1] == table_macros(),
          "table test not run after the repair");
    $display("pending hold: %0d requests", req_log_streams.size());
  endtask

  task automatic case_repair_window();
    defaults();
    ready_fast("repair window");
    // a repair of a macro outside the window is held until a window holds it
    rogue       = 1'b1;
    rogue_macro = 0;
    pend_inject[0] = 1'b1;
    js_mute     = 1'b1;
    qsc_timeout = 16'd0;
    @(negedge clk);
    pend_inject = '0;
    repeat (40) @(negedge clk);
    check(rep_req && rep_runs == 0, "repair run taken without a window");
    js_mute = 1'b0;
    wait_idle(2000);
    check(rep_runs == 1 && req_log_streams.size() == 1 && req_log_streams[0] == NS'(1),
          "repair not carried out in its stream's window");
    // a live stream keeps its repair pending and the group comes round again
    rogue      = 1'b0;
    js_live[0] = 1'b1;
    clear_queues();
    pend_inject[0] = 1'b1;
    pend_inject[NH] = 1'b1;
    @(negedge clk);
    pend_inject = '0;
    repeat (300) @(negedge clk);
    check(rep_pending[0] && !rep_pending[NH], "live stream repaired or tables not repaired");
    check(req_log_streams.size() >= 3, "pending repair not requested again");
    js_live = '0;
    for (int k = 0; k < 3000 && (rep_pending != '0 || rep_busy); k++) @(negedge clk);
    check(rep_pending == '0, "repair not carried out after the stream went idle");
    wait_idle(3000);
    // the window's own run comes before its repairs
    pend_plan[0] = 1'b1;
    clear_queues();
    start_run(NM'(1));
    wait_idle(3000);
    repeat (50) @(negedge clk);
    wait_idle(3000);
    check(run_log_mask.size() >= 2 && run_log_software[0], "software run not first");
    $display("repair window: %0d repair runs", rep_runs);
  endtask

  task automatic case_soak(input string name, input logic enable);
    defaults();
    fail_pct       = 20;
    start_pct      = $urandom_range(2, 30);
    abort_pct      = $urandom_range(0, 5);
    release_pct    = $urandom_range(1, 20);
    lock_pct       = 5;
    pend_pct       = $urandom_range(0, 30);
    tt_pct         = 20;
    ecc_pct        = 3;
    random_regs    = 1'b1;
    js_delay_max   = $urandom_range(1, 40);
    js_live_random = 1'b1;
    qsc_timeout    = 16'($urandom_range(0, 60));
    slice_period   = 24'($urandom_range(0, 1) ? $urandom_range(20, 300) : 0);
    ecc_thresh     = 8'($urandom_range(0, 8));
    tt_sweep       = 1'b1;
    budget_changes = enable;
    fuse_delay     = $urandom_range(1, 100);
    reset_dut(enable, $urandom_range(1, CFG.max_active));
    wait_done(name, 200000);
    repeat ($urandom_range(2000, 6000)) @(negedge clk);
    random_regs = 1'b0;
    want_start  = 1'b0;
    sw_abort    = 1'b0;
    ecc_ce      = '0;
    ecc_ue      = '0;
    slice_period = '0;
    pend_pct    = 0;
    js_live_random = 1'b0;
    js_live     = '0;
    lock        = 1'b0;
    release_mem  = 1'b0;
    // a time-out below the job scheduler's latency would refuse every window
    qsc_timeout  = '0;
    sw_target_go = 1'b0;
    tt_target_pending = 1'b0;
    begin
      int unsigned quiet;
      quiet = 0;
      for (int k = 0; k < 40000 && quiet < 100; k++) begin
        @(negedge clk);
        if (qsc_req || qsc_ack || sw_busy || march_busy || ana_busy || rep_busy || rep_pending != '0)
          quiet = 0;
        else quiet++;
      end
      if (quiet < 100) begin
        $error("soak did not drain: req %b ack %b sw %b pending %h window state %0d",
               qsc_req, qsc_ack, sw_busy, rep_pending, u_dut.u_win.win_q);
        errors++;
      end
    end
    $display("%s: %0d requests, %0d grants, %0d time-outs, %0d software runs, %0d repair runs",
             name, requests, grants, timeouts, sw_runs, rep_runs);
  endtask

  initial begin
    cycle    = 0;
    requests = 0;
    grants   = 0;
    timeouts = 0;
    sw_runs  = 0;
    sw_ends  = 0;
    aborts   = 0;
    rep_runs = 0;
    ecc_goes = 0;
    ecc_events = 0;
    js_ack   = 1'b0;
    js_wait  = 0;
    stream_live = '0;
    defaults();
    rst_n = 1'b0;
    build_order();

    // full-length POST at the largest budget, then with repairs
    case_post("post full length", 1'b1, CFG.max_active, 0);
    if (post_cycles >= POST_LIMIT) begin
      $error("POST took %0d cycles, limit %0d", post_cycles, POST_LIMIT);
      errors++;
    end
    if (waves != (NM + CFG.max_active - 1) / CFG.max_active) begin
      $error("%0d waves at the largest budget", waves);
      errors++;
    end
    case_post("post with repairs", 1'b0, CFG.max_active, 3);
    case_post("budget 0", 1'b0, 0, 1);
    case_post("budget 15", 1'b0, 15, 0);

    case_release_repairs();
    case_dropped();
    case_abort_early();
    case_timeout();
    case_ack_after_reset();
    case_ack_stuck();
    case_reset_mid();
    case_slices();
    case_lock();
    case_ecc();
    case_table_trigger();
    case_table_serve();
    case_pending_hold();
    case_repair_window();

    for (int iter = 0; iter < 6; iter++) begin
      case_soak($sformatf("soak post %0d", iter), 1'b1);
      case_soak($sformatf("soak release %0d", iter), 1'b0);
    end

    // reset during POST
    for (int iter = 0; iter < 5; iter++) begin
      defaults();
      abort_pct  = 5;
      fuse_delay = $urandom_range(1, 50);
      reset_dut(1'b1, $urandom_range(1, 15));
      repeat ($urandom_range(1, 300)) @(posedge clk);
      #3;
      rst_n = 1'b0;
      #1;
      if (march_start || mem_ready || post_done_evt || march_abort || sw_busy || !post_busy) begin
        $error("state kept across an asynchronous reset");
        errors++;
      end
      case_post($sformatf("after reset %0d", iter), 1'b0, $urandom_range(1, 15), 1);
    end

    if (errors == 0) $display("tb_sched: PASS");
    else $fatal(1, "tb_sched: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
