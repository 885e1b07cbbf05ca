module tb;

  timeunit 1ns; timeprecision 1ps;

  import cmb_lbist_pkg::*;

`ifdef LBIST_SMALL
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_SMALL;
`elsif LBIST_MIXED
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_MIXED;
`else
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT;
`endif
  localparam int unsigned NSEG = CFG.num_seg;
  localparam int unsigned R = CFG.reset_cycles;
  localparam logic [63:0] GOOD_SIG = 64'h0000_0000_600D_516E;
  localparam int unsigned MAX_REPORTS = 20;

  logic clk;
  logic rst_n;
  logic post_en;
  longint cyc;
  int unsigned num_errors;

  cmb_lbist_regs_out_t regs;
  cmb_lbist_run_req_t run_req;
  cmb_lbist_result_t ctrl_result;
  cmb_lbist_result_t result;
  cmb_lbist_seq_cmd_t cmd;
  cmb_lbist_rom_req_t rom_req;
  cmb_lbist_rom_rsp_t rom_rsp;
  logic hold_release;
  logic ctrl_busy;
  logic ctrl_last;
  logic ctrl_run_end;
  logic test_busy;
  logic [SEG_IDX_W-1:0] test_seg;
  logic dump_busy;
  logic seq_abort;
  logic seq_end;
  logic seq_aborted;
  logic sig_valid;
  logic [MAX_SIG_W-1:0] signature;
  logic sig_match;
  logic dump_empty;
  logic dump_flush;
  logic [NSEG-1:0] seg_test;
  logic [NSEG-1:0] seg_xb;
  logic [NSEG-1:0] seg_iso;
  logic [NSEG-1:0] seg_rst_n;
  logic [NSEG-1:0] seg_se;
  logic post_busy;
  logic post_done_evt;
  logic window;
  logic slice_busy;
  logic defer_inc;
  logic defer_evt;
  logic timeout_evt;
  logic [MAX_SEG-1:0][ENTRY_IDX_W-1:0] next_entry;
  logic qsc_req;
  logic qsc_ack;
  logic [NSEG-1:0] seg_live;
  logic logic_ready;

  cmb_lbist_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .run_req_i     (run_req),
      .abort_i       (regs.abort),
      .hold_release_i(hold_release),
      .busy_o        (ctrl_busy),
      .result_o      (ctrl_result),
      .result_last_o (ctrl_last),
      .run_end_o     (ctrl_run_end),
      .test_busy_o   (test_busy),
      .test_seg_o    (test_seg),
      .dump_busy_o   (dump_busy),
      .entry_regs_i  (regs.entry),
      .rom_req_o     (rom_req),
      .rom_rsp_i     (rom_rsp),
      .seq_cmd_o     (cmd),
      .seq_abort_o   (seq_abort),
      .seq_end_i     (seq_end),
      .seq_aborted_i (seq_aborted),
      .sig_valid_i   (sig_valid),
      .signature_i   (signature),
      .sig_match_i   (sig_match),
      .dump_empty_i  (dump_empty),
      .dump_flush_o  (dump_flush),
      .seg_test_o    (seg_test),
      .seg_xb_o      (seg_xb),
      .seg_iso_o     (seg_iso),
      .seg_rst_no    (seg_rst_n)
  );

  cmb_lbist_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .lbist_post_en_i   (post_en),
      .regs_i            (regs),
      .result_o          (result),
      .post_busy_o       (post_busy),
      .post_done_evt_o   (post_done_evt),
      .window_o          (window),
      .slice_busy_o      (slice_busy),
      .defer_inc_o       (defer_inc),
      .defer_evt_o       (defer_evt),
      .timeout_evt_o     (timeout_evt),
      .next_entry_o      (next_entry),
      .run_req_o         (run_req),
      .hold_release_o    (hold_release),
      .ctrl_busy_i       (ctrl_busy),
      .ctrl_result_i     (ctrl_result),
      .ctrl_result_last_i(ctrl_last),
      .ctrl_run_end_i    (ctrl_run_end),
      .qsc_req_o         (qsc_req),
      .qsc_ack_i         (qsc_ack),
      .seg_live_i        (seg_live),
      .logic_ready_o     (logic_ready)
  );

  cmb_lbist_rom_model u_rom (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(rom_req.valid),
      .req_addr_i (rom_req.addr),
      .rsp_valid_o(rom_rsp.valid),
      .rsp_err_o  (rom_rsp.err),
      .rsp_data_o (rom_rsp.data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= rst_n ? cyc + 1 : 0;
  end

  function automatic void report(string what);
    num_errors++;
    if (num_errors <= MAX_REPORTS) $display("%0d: %s", cyc, what);
  endfunction

  // pattern sequencer and misr, cycle exact at the ports of the run control
  longint seq_end_at;
  longint seq_a;
  bit seq_on;
  bit seq_stop;
  int unsigned seq_div;
  bit seq_pass;
  longint sig_at;

  always @(posedge clk) begin
    longint len;
    longint t;
    seq_end <= 1'b0;
    seq_aborted <= 1'b0;
    sig_valid <= 1'b0;
    if (!rst_n) begin
      seq_on <= 1'b0;
      seg_se <= '0;
      sig_at = -1;
    end else begin
      if (cmd.valid) begin
        len = longint'(cmd.len);
        t = len * cmd.div + 2 * cmd.gap + (cmd.loc ? 2 : 1);
        seq_a = cyc + 1;
        seq_end_at = cyc + 1 + cmd.gap + len * cmd.div + longint'(cmd.patterns) * t;
        seq_div = cmd.div;
        seq_pass = cmd.signature == GOOD_SIG;
        seq_on <= 1'b1;
        seq_stop = 1'b0;
        seg_se <= NSEG'(1) << cmd.seg;
      end
      if (seq_on) begin
        // an abort stops the test after its next strobe
        if (seq_abort && !seq_stop && cyc + 1 < seq_end_at) begin
          seq_stop = 1'b1;
          t = cyc + 1 + seq_div;
          if (t < seq_end_at) seq_end_at = t;
        end
        if (cyc + 1 == seq_end_at) begin
          seq_end <= 1'b1;
          seq_aborted <= seq_stop;
          seq_on <= 1'b0;
          seg_se <= '0;
          sig_at = seq_end_at + 2;
          if (seq_stop) seq_pass = 1'b0;
        end
      end
      if (cyc + 1 == sig_at) begin
        sig_valid <= 1'b1;
        sig_match <= seq_pass;
        signature <= seq_pass ? GOOD_SIG : 64'hBAD;
      end
    end
  end

  // dump fifo: slices of a dump run stay until the testbench pops them
  int unsigned dump_fill;
  assign dump_empty = (dump_fill == 0);
  always @(posedge clk) begin
    if (!rst_n || dump_flush) begin
      dump_fill <= 0;
    end else if (seq_end && cmd.dump === 1'b1) begin
      dump_fill <= 3;
    end
  end

  // job scheduler: acknowledge after ack_delay cycles, drop one cycle after the request
  int ack_delay;
  int ack_cnt;
  logic [NSEG-1:0] live_at_ack;
  always @(posedge clk) begin
    if (!rst_n) begin
      qsc_ack <= 1'b0;
      ack_cnt <= 0;
    end else if (qsc_req && !qsc_ack) begin
      if (ack_delay >= 0 && ack_cnt + 1 >= ack_delay) begin
        qsc_ack  <= 1'b1;
        seg_live <= live_at_ack;
        ack_cnt  <= 0;
      end else begin
        ack_cnt <= ack_cnt + 1;
      end
    end else if (!qsc_req) begin
      qsc_ack <= 1'b0;
      ack_cnt <= 0;
    end
  end

  // timeline of the one-test table
  longint t_iso;
  longint t_test;
  longint t_cmd;
  longint t_end;
  longint t_rst_fall;
  longint t_rst_rise;
  longint t_test_fall;
  int unsigned cur_seg;
  bit held_at_iso;
  longint t_rst_release;
  int num_tests;
  int num_results;
  cmb_lbist_result_t last_result;
  longint t_result;
  cmb_lbist_seq_cmd_t last_cmd;
  logic [NSEG-1:0] prev_iso;
  logic [NSEG-1:0] prev_test;
  logic [NSEG-1:0] prev_rst_n;
  longint t_ack;
  longint t_req_fall;
  longint t_iso_fall;
  int post_gap;
  longint t_start;
  int unsigned num_sw_results;
  longint t_abort;
  longint t_req_rise;
  int num_defer_inc;
  int num_defer_evt;
  int num_timeout;
  cmb_lbist_result_t results[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_iso   <= '0;
      prev_test  <= '0;
      prev_rst_n <= '0;
    end else begin
      if (seg_iso != prev_iso && seg_iso != '0) begin
        if (post_busy && num_tests > 0 && post_gap >= 0 && cyc != t_iso_fall + post_gap) begin
          report($sformatf("post test began at %0d, the one before ended at %0d", cyc, t_iso_fall));
        end
        t_iso = cyc;
        cur_seg = $clog2(seg_iso);
        held_at_iso = !seg_rst_n[cur_seg];
        t_test = -1;
        t_cmd = -1;
        t_end = -1;
        t_rst_fall = -1;
        t_rst_rise = -1;
        t_rst_release = -1;
        t_test_fall = -1;
      end
      if (seg_test != prev_test && seg_test != '0) t_test = cyc;
      if (seg_test == '0 && prev_test != '0) t_test_fall = cyc;
      if (cmd.valid) begin
        t_cmd = cyc;
        last_cmd = cmd;
      end
      if (seq_end) t_end = cyc;
      if (seg_iso != '0) begin
        if (!seg_rst_n[cur_seg] && prev_rst_n[cur_seg]) t_rst_fall = cyc;
        if (seg_rst_n[cur_seg] && !prev_rst_n[cur_seg]) begin
          if (t_end < 0 && t_rst_fall < 0) t_rst_release = cyc;
          else t_rst_rise = cyc;
        end
      end
      if (seg_iso == '0 && prev_iso != '0) begin
        t_iso_fall = cyc;
        num_tests++;
        check_test();
      end
      if (seg_xb != seg_iso) report("xb differs from iso");
      if (qsc_ack && !$past(qsc_ack)) t_ack = cyc;
      if (!qsc_req && $past(qsc_req)) t_req_fall = cyc;
      if (result.valid) begin
        num_results++;
        last_result = result;
        t_result = cyc;
        results.push_back(result);
      end
      if (logic_ready && !$past(logic_ready) && post_gap >= 0) begin
        if (cyc != t_iso_fall + 1) report("logic_ready not in the cycle after the last test");
        if (!$past(post_done_evt)) report("no post-done event with the last test");
        if (seg_rst_n != '1) report("segments held after post");
      end
      if (regs.start) t_start = cyc;
      if (result.valid && result.origin == ORIGIN_SW) num_sw_results++;
      if (regs.abort) t_abort = cyc;
      if (qsc_req && !$past(qsc_req)) t_req_rise = cyc;
      if (result.valid && result.outcome == OUT_DEFERRED && result.origin == ORIGIN_SLICE) begin
        if (!defer_inc) report("deferred slice not counted with its result");
      end
      if (defer_inc) num_defer_inc++;
      if (defer_evt) num_defer_evt++;
      if (timeout_evt) num_timeout++;
      prev_iso   <= seg_iso;
      prev_test  <= seg_test;
      prev_rst_n <= seg_rst_n;
    end
  end

  // the release goes as from E when the abort came while isolating
  function automatic void check_test();
    longint e;
    e = (t_end >= 0) ? t_end : t_rst_fall - 1;
    if (t_end >= 0) begin
      if (t_test != t_iso + 1) report($sformatf("test rose at %0d, iso at %0d", t_test, t_iso));
      if (t_cmd != t_iso + 4) report($sformatf("command at %0d, iso at %0d", t_cmd, t_iso));
      if (held_at_iso && t_rst_release != t_iso + 2) begin
        report($sformatf("held segment released at %0d, iso at %0d", t_rst_release, t_iso));
      end
    end
    if (t_rst_fall != e + 1) report($sformatf("reset fell at %0d, E at %0d", t_rst_fall, e));
    if (t_test >= 0 && t_test_fall != e + 2)
      report($sformatf("test fell at %0d, E at %0d", t_test_fall, e));
    if (t_rst_rise != e + R + 1) report($sformatf("reset rose at %0d, E at %0d", t_rst_rise, e));
    if (cyc != e + R + 3) report($sformatf("iso fell at %0d, E at %0d", cyc, e));
  endfunction

  function automatic logic [31:0] ctl_word(int unsigned p, int unsigned d, int unsigned g, bit loc,
                                           bit dump, bit last, bit valid);
    return {valid, last, 5'd0, dump, loc, 3'(g), 4'(d), 16'(p)};
  endfunction

  function automatic void rom_entry(int unsigned seg, int unsigned entry, logic [31:0] ctl,
                                    logic [31:0] seed, logic [63:0] sig);
    int unsigned base;
    base = seg * 128 + entry * 8;
    u_rom.set_word(base + 0, ctl);
    u_rom.set_word(base + 1, seed);
    u_rom.set_word(base + 2, 32'h0);
    u_rom.set_word(base + 3, 32'h0);
    u_rom.set_word(base + 4, sig[31:0]);
    u_rom.set_word(base + 5, sig[63:32]);
  endfunction

  task automatic do_reset(bit strap);
    rst_n = 1'b0;
    post_en = strap;
    regs = '0;
    regs.qsc_timeout = 16'd1024;
    regs.seg_en = '1;
    num_tests = 0;
    num_results = 0;
    results.delete();
    num_defer_inc = 0;
    num_defer_evt = 0;
    num_timeout   = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #0.5;
  endtask

  task automatic wait_ready(int limit);
    int n;
    n = 0;
    while (!logic_ready && n < limit) begin
      wait_cycles(1);
      n++;
    end
    if (!logic_ready) report("logic_ready never rose");
  endtask

  task automatic wait_result(int limit);
    int start;
    int n;
    start = num_results;
    n = 0;
    while (num_results == start && n < limit) begin
      wait_cycles(1);
      n++;
    end
    if (num_results == start) report("no result");
  endtask

  task automatic sw_start(int unsigned seg, int unsigned entry, bit from_regs);
    regs.start = 1'b1;
    regs.run_seg = SEG_IDX_W'(seg);
    regs.run_entry = ENTRY_IDX_W'(entry);
    regs.run_from_regs = from_regs;
    wait_cycles(1);
    regs.start = 1'b0;
  endtask

  task automatic sw_abort();
    regs.abort = 1'b1;
    wait_cycles(1);
    regs.abort = 1'b0;
  endtask

  task automatic expect_result(cmb_lbist_origin_e origin, cmb_lbist_outcome_e outcome,
                               int unsigned seg, string what);
    if (last_result.origin != origin || last_result.outcome != outcome || last_result.seg != seg) begin
      report($sformatf(
             "%s: result origin %0d outcome %0d seg %0d, expected %0d %0d %0d",
             what,
             last_result.origin,
             last_result.outcome,
             last_result.seg,
             origin,
             outcome,
             seg
             ));
    end
  endtask

  // every segment a two-entry list, segment 1 entry 1 failing
  task automatic load_rom();
    u_rom.clear();
    for (int unsigned s = 0; s < NSEG; s++) begin
      rom_entry(s, 0, ctl_word(2, 1, 2, 0, 0, 0, 1), 32'h1234_5678 + s, GOOD_SIG);
      rom_entry(s, 1, ctl_word(1, 2, 1, 1, 0, 1, 1), 32'h0BAD_F00D + s,
                (s == 1) ? 64'h1 : GOOD_SIG);
    end
  endtask

  initial begin
    longint t0;
    int n;
    num_errors = 0;
    num_sw_results = 0;
    post_gap = -1;
    ack_delay = 3;
    live_at_ack = '0;
    seg_live = '0;
    #0.1;
    u_rom.set_latency(1, 4);

    // strap low: ready and out of reset from cycle 2
    load_rom();
    do_reset(1'b0);
    @(posedge clk);
    #0.5;
    if (logic_ready || seg_rst_n != '0) report("ready in cycle 1 without post");
    wait_cycles(1);
    if (!logic_ready || seg_rst_n != '1) report("not ready in cycle 2 without post");
    wait_cycles(20);
    if (num_tests != 0 || window) report("test without post");

    // post over every list, one failing entry, back to back
    post_gap = 1;
    do_reset(1'b1);
    wait_ready(200000);
    if (num_tests != 2 * NSEG) report($sformatf("post ran %0d tests", num_tests));
    if (num_results != 2 * NSEG) report($sformatf("post gave %0d results", num_results));
    n = 0;
    foreach (results[i]) begin
      if (results[i].outcome == OUT_FAIL) n++;
      if (results[i].origin != ORIGIN_POST) report("post result with another origin");
    end
    if (n != 1) report($sformatf("post gave %0d failures", n));
    if (seg_rst_n != '1) report("segment held after post");

    // post with an empty list and a rom error
    post_gap = -1;
    load_rom();
    rom_entry(0, 0, ctl_word(2, 1, 2, 0, 0, 0, 0), 32'h1, GOOD_SIG);
    if (NSEG > 2) u_rom.set_error(2 * 128 + 1 * 8 + 3, 1'b1);
    do_reset(1'b1);
    wait_ready(200000);
    foreach (results[i]) begin
      $display("post result seg %0d entry %0d outcome %0d", results[i].seg, results[i].entry,
               results[i].outcome);
    end
    if (results[0].outcome != OUT_NOT_RUN || results[0].seg != 0) report("empty list not reported");
    u_rom.set_error(2 * 128 + 1 * 8 + 3, 1'b0);

    // software run from the rom, fixed cost from the acknowledge
    load_rom();
    do_reset(1'b0);
    regs.qsc_timeout = 16'd16;
    wait_cycles(30);
    sw_start(NSEG - 1, 0, 0);
    wait_result(100000);
    expect_result(ORIGIN_SW, OUT_PASS, NSEG - 1, "software run");
    n = int'(t_iso_fall - t_ack) - 2 * int'(last_cmd.len * last_cmd.div + 2 * last_cmd.gap + 1);
    $display("fixed cost of a software run: %0d cycles, bound %0d", n,
             last_cmd.len * last_cmd.div + 2 * last_cmd.gap + 64);
    if (n > int'(last_cmd.len * last_cmd.div + 2 * last_cmd.gap + 64))
      report("fixed cost over its bound");
    if (t_result != t_iso_fall) report("result not in the cycle iso fell");
    wait_cycles(2);
    if (t_req_fall != t_iso_fall + 1) report("request did not fall the cycle after iso");

    // software run from the entry registers, failing
    wait_cycles(10);
    regs.entry.ctl = ctl_word(1, 1, 1, 0, 0, 0, 1);
    regs.entry.seed = 32'h5;
    regs.entry.signature = 64'h77;
    sw_start(0, 0, 1);
    wait_result(100000);
    expect_result(ORIGIN_SW, OUT_FAIL, 0, "run from the registers");

    // illegal entry from the registers
    wait_cycles(10);
    regs.entry.ctl = ctl_word(1, 3, 1, 0, 0, 0, 1);
    sw_start(0, 0, 1);
    wait_result(100000);
    expect_result(ORIGIN_SW, OUT_NOT_RUN, 0, "illegal divider");

    // abort while waiting for the acknowledge
    wait_cycles(10);
    ack_delay = 30;
    regs.qsc_timeout = 16'd0;
    sw_start(1, 0, 0);
    wait_cycles(5);
    sw_abort();
    wait_cycles(1);
    expect_result(ORIGIN_SW, OUT_ABORTED, 1, "abort while waiting");
    if (!window) report("request withdrawn after an abort");
    wait_cycles(40);
    if (window || num_tests != 2) report("aborted run used its grant");

    // abort while fetching
    ack_delay = 2;
    u_rom.set_latency(4, 4);
    sw_start(1, 0, 0);
    while (!ctrl_busy) wait_cycles(1);
    wait_cycles(2);
    sw_abort();
    wait_result(100);
    expect_result(ORIGIN_SW, OUT_ABORTED, 1, "abort while fetching");
    if (last_result.isolated) report("abort while fetching recorded");
    u_rom.set_latency(1, 4);

    // abort while isolating, from I to I+4
    for (int k = 0; k <= 4; k++) begin
      wait_cycles(20);
      sw_start(1, 0, 0);
      while (seg_iso == '0) wait_cycles(1);
      wait_cycles(k);
      sw_abort();
      wait_result(100);
      expect_result(ORIGIN_SW, OUT_ABORTED, 1, "abort while isolating");
      if (!last_result.isolated) report("abort while isolating not recorded");
      if (t_rst_fall != t_abort + 1)
        report($sformatf("abort at I+%0d: reset fell at %0d", k, t_rst_fall));
      if ((k == 0) != (t_test < 0))
        report($sformatf("abort at I+%0d: test rose at %0d", k, t_test));
      if (t_cmd >= 0) report($sformatf("abort at I+%0d: command given", k));
    end

    // abort in the patterns
    wait_cycles(20);
    sw_start(2 % NSEG, 0, 0);
    while (seg_se == '0) wait_cycles(1);
    wait_cycles(7);
    sw_abort();
    wait_result(100);
    expect_result(ORIGIN_SW, OUT_ABORTED, 2 % NSEG, "abort in the patterns");

    // live segment at the acknowledge
    wait_cycles(20);
    live_at_ack = NSEG'(1);
    sw_start(0, 0, 0);
    wait_result(200);
    expect_result(ORIGIN_SW, OUT_DEFERRED, 0, "live segment");
    wait_cycles(1);
    if (t_req_fall != t_ack + 1)
      report("unused window not released in the cycle after the acknowledge");
    live_at_ack = '0;

    // time-out
    wait_cycles(20);
    regs.qsc_timeout = 16'd6;
    ack_delay = 20;
    sw_start(0, 0, 0);
    wait_result(200);
    expect_result(ORIGIN_SW, OUT_DEFERRED, 0, "time-out");
    if (t_result != t_start + 6)
      report($sformatf("deferred at %0d, started at %0d", t_result, t_start));
    wait_cycles(40);
    if (num_timeout != 1) report("time-out event missing");
    if (window) report("request held after the late grant");

    // dump run waits for its slices
    ack_delay = 2;
    regs.entry.ctl = ctl_word(1, 1, 1, 0, 1, 0, 1);
    regs.entry.seed = 32'h5;
    regs.entry.signature = GOOD_SIG;
    sw_start(0, 0, 1);
    while (seg_iso == '0) wait_cycles(1);
    while (seg_iso != '0) wait_cycles(1);
    wait_cycles(5);
    if (!window || !dump_busy) report("dump run ended with slices left");
    dump_fill = 0;
    wait_result(10);
    expect_result(ORIGIN_SW, OUT_PASS, 0, "dump run");
    wait_cycles(1);
    if (t_req_fall != t_result + 1) report("dump run window not released after its decision");

    // abort of a dump run past its last strobe flushes and keeps the compare
    wait_cycles(10);
    sw_start(0, 0, 1);
    while (seg_iso == '0) wait_cycles(1);
    while (seg_iso != '0) wait_cycles(1);
    wait_cycles(3);
    sw_abort();
    expect_result(ORIGIN_SW, OUT_PASS, 0, "dump run aborted past its last strobe");
    if (t_result != t_abort) report("aborted dump run not decided in the abort cycle");
    wait_cycles(2);
    if (dump_fill != 0) report("fifo not flushed");

    // slice time-out at the expiring cycle
    wait_cycles(10);
    ack_delay = -1;
    regs.qsc_timeout = 16'd8;
    regs.slice_period = 24'd20;
    n = num_defer_inc;
    wait_result(200);
    regs.slice_period = '0;
    expect_result(ORIGIN_SLICE, OUT_DEFERRED, 0, "slice time-out");
    if (t_result != t_req_rise + 8)
      report($sformatf("slice deferred at %0d, request rose at %0d", t_result, t_req_rise));
    if (num_defer_inc != n + 1) report("slice time-out not counted");
    ack_delay = 2;
    wait_cycles(20);
    if (window) report("late grant not released");

    // slices rotate over the enabled segments, live ones skipped
    wait_cycles(10);
    n = num_tests;
    regs.seg_en = '0;
    regs.seg_en[NSEG-1:0] = '1;
    regs.seg_en[1] = 1'b0;
    regs.slice_period = 24'd50;
    regs.slice_period_we = 1'b1;
    wait_cycles(1);
    regs.slice_period_we = 1'b0;
    live_at_ack = (NSEG > 2) ? NSEG'(1) : '0;
    t0 = cyc;
    while (num_tests < n + 3 && cyc < t0 + 200000) wait_cycles(1);
    regs.slice_period = '0;
    wait_cycles(3000);
    n = 0;
    foreach (results[i]) begin
      if (results[i].origin == ORIGIN_SLICE) begin
        $display("slice seg %0d entry %0d outcome %0d", results[i].seg, results[i].entry,
                 results[i].outcome);
      end
    end
    live_at_ack = '0;

    // eight deferred slices in a row
    live_at_ack = '1;
    num_defer_inc = 0;
    n = num_defer_evt;
    regs.slice_period = 24'd10;
    wait_cycles(2000);
    regs.slice_period = '0;
    wait_cycles(100);
    if (num_defer_evt == n) report("no deferral event");
    if (num_defer_inc / 8 != num_defer_evt - n) begin
      report($sformatf("%0d deferrals gave %0d events", num_defer_inc, num_defer_evt - n));
    end
    live_at_ack = '0;

    // random traffic beside slices: every start ends in exactly one software result
    regs.slice_period = 24'd30;
    regs.qsc_timeout = 16'd40;
    for (int i = 0; i < 80; i++) begin
      int unsigned first_result;
      ack_delay = ($urandom_range(5) == 0) ? -1 : int'($urandom_range(30, 1));
      live_at_ack = NSEG'($urandom);
      regs.seg_en = '0;
      regs.seg_en[NSEG-1:0] = NSEG'($urandom);
      regs.entry.ctl = ctl_word(
          $urandom_range(
              3, 1
          ),
          1 << $urandom_range(
              3
          ),
          $urandom_range(
              3, 1
          ),
          $urandom_range(
              1
          ),
          0,
          0,
          $urandom_range(
              9) != 0
      );
      regs.entry.seed = $urandom_range(3);
      regs.entry.signature = ($urandom_range(1) != 0) ? GOOD_SIG : 64'h0;
      first_result = num_sw_results;
      sw_start($urandom_range(NSEG - 1), $urandom_range(CFG.entries - 1), $urandom_range(1));
      if ($urandom_range(2) == 0) begin
        wait_cycles($urandom_range(80, 1));
        if (num_sw_results == first_result) sw_abort();
      end
      n = 0;
      while (num_sw_results == first_result && n < 20000) begin
        wait_cycles(1);
        n++;
      end
      if (num_sw_results != first_result + 1)
        report($sformatf("start %0d gave %0d results", i, num_sw_results - first_result));
      wait_cycles($urandom_range(20));
    end
    regs.slice_period = '0;
    ack_delay = 2;
    n = 0;
    while (window && n < 20000) begin
      wait_cycles(1);
      n++;
    end
    if (window) report("window held after the random traffic");

    if (num_errors == 0 && u_rom.errors() == 0) $display("TEST tb_lbist_ctrl PASS");
    else $error("TEST tb_lbist_ctrl FAIL %0d errors", num_errors + u_rom.errors());
    $finish;
  end

  initial begin
    #20_000_000;
    $error("TEST tb_lbist_ctrl FAIL time limit");
    $finish;
  end

endmodule
