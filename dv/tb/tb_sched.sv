module tb;

  import cmb_pkg::*;

`ifdef CMB_SMALL
  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
`else
  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
`endif
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned ENGINE_OVERHEAD = 12;
  localparam int unsigned GAP_MAX = 4;
  // cycles from the analyzer going idle to the end of POST, for the fences that follow the
  // last verdicts
  localparam int unsigned SETTLE = 4;
  localparam int unsigned POST_LIMIT = 52000;
  localparam int unsigned RUN_W = $bits(cmb_run_req_t);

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
  logic march_start;
  cmb_run_req_t march_run;
  logic [MAX_PWIDTH-1:0] march_cmp_mask;
  logic march_abort;
  logic march_busy;
  logic march_done;
  logic march_fail;
  logic march_software;
  logic ana_busy;
  logic post_busy;
  logic post_fail;
  logic post_done_evt;
  logic mem_ready;
  logic wait_release;
  logic sw_busy;
  logic start_ok;

  cmb_sched #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .post_en_i       (post_en),
      .fuse_done_i     (fuse_done),
      .budget_i        (budget),
      .sw_start_i      (sw_start),
      .sw_run_i        (sw_run),
      .sw_cmp_mask_i   (sw_cmp_mask),
      .sw_abort_i      (sw_abort),
      .release_i       (release_mem),
      .march_start_o   (march_start),
      .march_run_o     (march_run),
      .march_cmp_mask_o(march_cmp_mask),
      .march_abort_o   (march_abort),
      .march_busy_i    (march_busy),
      .march_done_i    (march_done),
      .march_fail_i    (march_fail),
      .march_software_i(march_software),
      .ana_busy_i      (ana_busy),
      .tt_busy_i       ('0),
      .hold_mask_o     (hold_mask),
      .post_busy_o     (post_busy),
      .post_fail_o     (post_fail),
      .post_done_evt_o (post_done_evt),
      .mem_ready_o     (mem_ready),
      .wait_release_o  (wait_release),
      .sw_busy_o       (sw_busy),
      .start_ok_o      (start_ok)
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

  // fuse load stand-in
  int unsigned cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle     <= 0;
      fuse_done <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (cycle + 1 >= fuse_delay) fuse_done <= 1'b1;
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
  // its end
  logic ana_run;
  int unsigned ana_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ana_busy <= 1'b0;
      ana_run  <= 1'b0;
      ana_left <= 0;
    end else begin
      if (march_start && !march_run.phys && !march_run.stop_on_fail && ana_delay_max != 0) begin
        ana_busy <= 1'b1;
        ana_run  <= 1'b1;
      end else if (ana_run && march_done) begin
        ana_run  <= 1'b0;
        ana_left <= $urandom_range(1, ana_delay_max);
      end else if (ana_busy && !ana_run) begin
        if (ana_left <= 1) ana_busy <= 1'b0;
        ana_left <= ana_left - 1;
      end
    end
  end

  // register file stand-in: a start write is refused unless start_ok_o
  logic want_start;

  assign sw_start = want_start && start_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_start  <= 1'b0;
      sw_abort    <= 1'b0;
      release_mem <= 1'b0;
    end else begin
      want_start  <= ($urandom_range(0, 99) < start_pct);
      sw_abort    <= ($urandom_range(0, 99) < abort_pct);
      release_mem <= ($urandom_range(0, 999) < release_pct);
      sw_run      <= cmb_run_req_t'(RUN_W'({$urandom(), $urandom(), $urandom()}));
      sw_cmp_mask <= MAX_PWIDTH'({$urandom(), $urandom(), $urandom()});
    end
  end

  // scheduler checker
  int unsigned position;
  int unsigned waves;
  int unsigned wave_ref;
  logic wave_due;
  logic fail_any;
  logic end_due;
  int unsigned end_ref;
  int unsigned done_events;
  int unsigned released_at;
  logic released;
  logic fuse_done_prev;
  logic mem_ready_prev;
  logic sw_pending;
  logic sw_pending_prev;
  logic [NM-1:0] hold_mask;
  logic sw_waiting;
  logic abort_hold;
  logic ana_busy_prev;
  cmb_run_req_t sw_run_expected;
  logic [MAX_PWIDTH-1:0] sw_cmp_expected;
  logic sw_active;
  logic abort_due;
  logic start_prev;
  logic busy_prev;
  logic ready_prev_low;
  int unsigned sw_runs;
  int unsigned aborts;
  int unsigned post_cycles;
  logic [NM-1:0] covered;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position       <= 0;
      waves          <= 0;
      wave_ref       <= 0;
      wave_due       <= 1'b0;
      fail_any       <= 1'b0;
      end_due        <= 1'b0;
      end_ref        <= 0;
      done_events    <= 0;
      released       <= 1'b0;
      released_at    <= 0;
      fuse_done_prev <= 1'b0;
      mem_ready_prev <= 1'b0;
      sw_pending     <= 1'b0;
      abort_hold     <= 1'b0;
      ana_busy_prev  <= 1'b0;
      sw_pending_prev <= 1'b0;
      sw_active      <= 1'b0;
      abort_due      <= 1'b0;
      start_prev     <= 1'b0;
      busy_prev      <= 1'b0;
      ready_prev_low <= 1'b1;
      covered        <= '0;
      sw_runs        <= 0;
      aborts         <= 0;
      post_cycles    <= 0;
    end else begin
      fuse_done_prev <= fuse_done;
      mem_ready_prev <= mem_ready;
      start_prev     <= march_start;
      busy_prev      <= march_busy;
      ready_prev_low <= !(mem_ready || wait_release);
      ana_busy_prev  <= ana_busy;
      sw_pending_prev <= sw_pending && !march_start;

      // POST opens when the fuse load ends
      if (fuse_done && !fuse_done_prev && post_en) begin
        wave_due <= 1'b1;
        wave_ref <= cycle;
      end

      // starts
      if (march_start) begin
        if (march_busy) begin
          $error("start while the engine is busy");
          errors++;
        end
        if (ana_busy) begin
          $error("start while the analyzer is busy");
          errors++;
        end
        if (sw_pending) begin
          if (march_run != sw_run_expected || march_cmp_mask != sw_cmp_expected) begin
            $error("software run not passed through");
            errors++;
          end
        end else if (!wave_due) begin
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
      end else if (sw_pending && sw_pending_prev && !ana_busy_prev) begin
        $error("software start not forwarded once the analyzer was idle");
        errors++;
      end
      // the gap counts from the later of the done and the fall of either busy
      if (wave_due && ((march_busy && !march_done) || ana_busy)) wave_ref <= cycle;
      if (wave_due && !march_start && cycle - wave_ref > GAP_MAX + 2 && !march_busy && !ana_busy)
      begin
        $error("wave %0d not started", waves);
        errors++;
        wave_due <= 1'b0;
      end

      // software start requests, owed until forwarded
      sw_pending <= sw_start || (sw_pending && !march_start);
      if (sw_start) begin
        sw_run_expected          <= sw_run;
        sw_run_expected.software <= 1'b1;
        sw_cmp_expected          <= sw_cmp_mask;
        sw_runs                  <= sw_runs + 1;
      end

      // wave ends
      if (march_done && !march_software) begin
        fail_any <= fail_any || march_fail;
        if (position >= NM) begin
          end_due <= 1'b1;
          end_ref <= cycle;
        end else begin
          wave_due <= 1'b1;
          wave_ref <= cycle;
        end
      end

      // software run tracking
      if (sw_start) sw_active <= 1'b1;
      else if (march_done && march_software) sw_active <= 1'b0;
      if (sw_busy != sw_active) begin
        $error("sw_busy %0b, expected %0b", sw_busy, sw_active);
        errors++;
      end

      // abort forwarding, held while the start waits for the analyzer
      sw_waiting = sw_start || (sw_pending && !march_start);
      abort_hold <= (abort_hold || (sw_abort && sw_busy && !march_done)) && sw_waiting;
      abort_due  <= ((sw_abort && sw_busy && !march_done) || abort_hold) && !sw_waiting;
      if (march_abort && !abort_due) begin
        $error("abort forwarded without a software run");
        errors++;
      end
      if (abort_due && !march_abort) begin
        $error("software abort not forwarded");
        errors++;
      end
      if (march_abort) aborts <= aborts + 1;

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
        if (post_en) begin
          if (!end_due || cycle - end_ref > 2 + SETTLE) begin
            $error("POST_DONE out of place");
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
          post_cycles <= cycle;
        end else begin
          if (!released || cycle - released_at > 2) begin
            $error("POST_DONE without a release");
            errors++;
          end
          if (post_fail) begin
            $error("post_fail set without POST");
            errors++;
          end
        end
      end
      // the analyzer holds the end of POST while it is busy
      if (end_due && ana_busy) end_ref <= cycle;
      if (end_due && !post_done_evt && cycle - end_ref > 2 + SETTLE && done_events == 0) begin
        $error("POST_DONE missing");
        errors++;
        end_due <= 1'b0;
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
        if (wait_release != (fuse_done_prev && !released && done_events == 0 && !post_done_evt))
        begin
          $error("wait_release %0b at cycle %0d", wait_release, cycle);
          errors++;
        end
        if (march_start && !sw_pending) begin
          $error("automatic run with POST disabled");
          errors++;
        end
      end

      // start_ok must follow the run and POST state
      if (start_ok && (!fuse_done || post_busy || sw_busy || march_busy)) begin
        $error("start_ok while a start must be refused");
        errors++;
      end
      if (!start_ok && (mem_ready || wait_release) && !sw_busy && !march_busy && !busy_prev &&
          !march_start && !start_prev && !ready_prev_low) begin
        $error("start_ok low while idle at cycle %0d", cycle);
        errors++;
      end
    end
  end

  task automatic run_case(input string name, input logic enable, input int unsigned budget_value,
                          input int unsigned cycles_after);
    int unsigned limit;
    rst_n   = 1'b0;
    post_en = enable;
    budget  = BUDGET_W'(budget_value);
    repeat (3) @(posedge clk);
    if (march_start || mem_ready || post_done_evt || wait_release || sw_busy || start_ok) begin
      $error("%s: outputs not at reset values during reset", name);
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    limit = enable ? 200000 : 20000;
    while (done_events == 0 && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (done_events == 0) begin
      $error("%s: POST or release never ended", name);
      errors++;
    end
    repeat (cycles_after) @(posedge clk);
    $display("%s: %0d waves, post_fail %0b, %0d software runs, %0d aborts, done at cycle %0d",
             name, waves, post_fail, sw_runs, aborts, post_cycles);
  endtask

  initial begin
    rst_n          = 1'b0;
    post_en        = 1'b1;
    budget         = BUDGET_W'(CFG.max_active);
    real_length    = 1'b1;
    budget_changes = 1'b0;
    fail_pct       = 0;
    start_pct      = 0;
    abort_pct      = 0;
    release_pct    = 0;
    fuse_delay     = NM * 4;
    ana_delay_max  = 16;
    build_order();

    // full-length POST at the largest budget
    run_case("post full length", 1'b1, CFG.max_active, 10);
    if (post_cycles >= POST_LIMIT) begin
      $error("POST took %0d cycles, limit %0d", post_cycles, POST_LIMIT);
      errors++;
    end
    if (waves != (NM + CFG.max_active - 1) / CFG.max_active) begin
      $error("%0d waves at the largest budget", waves);
      errors++;
    end

    // failing waves, then software runs and aborts
    real_length = 1'b0;
    fail_pct    = 50;
    abort_pct   = 5;
    start_pct   = 20;
    run_case("post with fails", 1'b1, CFG.max_active, 400);

    // out-of-range straps select max_active
    fail_pct  = 0;
    start_pct = 0;
    run_case("budget 0", 1'b1, 0, 5);
    run_case("budget 15", 1'b1, 15, 5);

    // budget rewritten during waves, random fails and traffic
    budget_changes = 1'b1;
    for (int iter = 0; iter < 30; iter++) begin
      fail_pct = ($urandom_range(0, 1) == 0) ? 0 : 20;
      start_pct = $urandom_range(0, 30);
      abort_pct = $urandom_range(0, 10);
      fuse_delay = $urandom_range(1, 200);
      release_pct = 5;
      run_case($sformatf("budget changes %0d", iter), 1'b1, $urandom_range(1, CFG.max_active),
               $urandom_range(0, 300));
    end
    budget_changes = 1'b0;

    // POST disabled: wait for the release, software runs meanwhile
    for (int iter = 0; iter < 10; iter++) begin
      start_pct   = $urandom_range(0, 40);
      abort_pct   = $urandom_range(0, 10);
      release_pct = $urandom_range(1, 20);
      fuse_delay  = $urandom_range(1, 100);
      run_case($sformatf("release %0d", iter), 1'b0, 1, $urandom_range(0, 300));
    end
    release_pct = 0;

    // reset during POST
    for (int iter = 0; iter < 10; iter++) begin
      rst_n      = 1'b0;
      post_en    = 1'b1;
      start_pct  = 0;
      abort_pct  = 5;
      fuse_delay = $urandom_range(1, 50);
      repeat (2) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      repeat ($urandom_range(1, 300)) @(posedge clk);
      #3;
      rst_n = 1'b0;
      #1;
      if (march_start || mem_ready || post_done_evt || march_abort || sw_busy || !post_busy) begin
        $error("state kept across an asynchronous reset");
        errors++;
      end
      run_case($sformatf("after reset %0d", iter), 1'b1, $urandom_range(1, 15), 20);
    end

    if (errors == 0) $display("tb_sched: PASS");
    else $fatal(1, "tb_sched: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
