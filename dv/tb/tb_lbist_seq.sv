module tb;

  import cmb_lbist_pkg::*;
  import cmb_lbist_taps_pkg::*;

`ifdef LBIST_SMALL
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_SMALL;
`elsif LBIST_MIXED
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_MIXED;
`else
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT;
`endif
  localparam int unsigned NSEG = CFG.num_seg;
  localparam int unsigned NC = CFG.num_chains;
  localparam int unsigned MISR_W = CFG.misr_w;
  localparam int unsigned FREE_W = $clog2(CFG.fifo_depth + 1);
  localparam int unsigned LMAX = 16;
  localparam int unsigned TIMEOUT = 20000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // units under test
  cmb_lbist_seq_cmd_t                           cmd;
  logic                                         abort;
  logic                                         end_evt;
  logic                                         aborted;
  logic                 [     NSEG-1:0]         seg_se;
  logic                 [     NSEG-1:0]         seg_clk_en;
  logic                                         prpg_step;
  logic                                         strobe_unload;
  logic                                         strobe_dump;
  logic                                         strobe_last;
  logic                 [    LEN_W-1:0]         strobe_index;
  logic                 [   FREE_W-1:0]         dump_free;
  logic                 [       NC-1:0]         scan_in;
  logic                 [     NSEG-1:0][NC-1:0] scan_out;
  logic                                         dump_push;
  logic                 [    LEN_W-1:0]         dump_index;
  logic                 [       NC-1:0]         dump_slice;
  logic                                         sig_valid;
  logic                 [MAX_SIG_W-1:0]         signature;
  logic                                         sig_match;
  logic                                         pop;
  logic                                         flush;
  cmb_lbist_dump_head_t                         head;
  logic                                         dump_empty;

  cmb_lbist_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_i          (cmd),
      .abort_i        (abort),
      .end_o          (end_evt),
      .aborted_o      (aborted),
      .seg_se_o       (seg_se),
      .seg_clk_en_o   (seg_clk_en),
      .prpg_step_o    (prpg_step),
      .strobe_unload_o(strobe_unload),
      .strobe_dump_o  (strobe_dump),
      .strobe_last_o  (strobe_last),
      .strobe_index_o (strobe_index),
      .dump_free_i    (dump_free)
  );

  cmb_lbist_prpg #(
      .CFG(CFG)
  ) u_prpg (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .load_i   (cmd.valid),
      .seed_i   (cmd.seed),
      .step_i   (prpg_step),
      .scan_in_o(scan_in)
  );

  cmb_lbist_misr #(
      .CFG(CFG)
  ) u_misr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmd_i          (cmd),
      .scan_out_i     (scan_out),
      .strobe_unload_i(strobe_unload),
      .strobe_dump_i  (strobe_dump),
      .strobe_last_i  (strobe_last),
      .strobe_index_i (strobe_index),
      .dump_push_o    (dump_push),
      .dump_index_o   (dump_index),
      .dump_slice_o   (dump_slice),
      .sig_valid_o    (sig_valid),
      .signature_o    (signature),
      .sig_match_o    (sig_match)
  );

  cmb_lbist_dump #(
      .CFG(CFG)
  ) u_dump (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (dump_push),
      .push_index_i(dump_index),
      .push_slice_i(dump_slice),
      .pop_i       (pop),
      .head_o      (head),
      .flush_i     (flush),
      .empty_o     (dump_empty),
      .free_o      (dump_free)
  );

  int errors;
  int unsigned cycle;
  int unsigned total_stalls;
  int unsigned total_aborted;
  int unsigned total_matched;

  always @(posedge clk) cycle <= cycle + 1;

  // segment model of the segment under test, chains of unequal length
  int unsigned test_seg;
  int unsigned chain_len[NC];
  logic [NC-1:0] cells[LMAX];
  logic [NSEG-1:0][NC-1:0] noise;

  always_comb begin
    scan_out = noise;
    for (int c = 0; c < NC; c++) scan_out[test_seg][c] = cells[chain_len[c]-1][c];
  end

  always @(posedge clk) begin
    for (int s = 0; s < NSEG; s++) noise[s] <= {$urandom, $urandom};
  end

  function automatic void capture();
    logic [NC-1:0] old[LMAX];
    old = cells;
    for (int c = 0; c < NC; c++) begin
      for (int i = 0; i < LMAX; i++) begin
        cells[i][c] = old[i][c] ^ (old[(i+1)%LMAX][(c+1)%NC] & old[i][(c+2)%NC]) ^ (i % 3 == 0);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (seg_clk_en[test_seg]) begin
      if (seg_se[test_seg]) begin
        for (int i = LMAX - 1; i > 0; i--) cells[i] <= cells[i-1];
        cells[0] <= scan_in;
      end else begin
        capture();
      end
    end
  end

  // reference models of the specification
  function automatic logic [31:0] prpg_next(logic [31:0] state);
    return {state[30:0], 1'b0} ^ (state[31] ? CFG.prpg_poly : 32'h0);
  endfunction

  function automatic logic [NC-1:0] shifter(logic [31:0] state);
    logic [NC-1:0] bits;
    for (int c = 0; c < NC; c++) bits[c] = ^(state & PS_TAPS[c]);
    return bits;
  endfunction

  function automatic logic [MISR_W-1:0] misr_next(logic [MISR_W-1:0] misr, logic [NC-1:0] u);
    logic [MISR_W-1:0] in;
    in = '0;
    for (int c = 0; c < NC; c++) in[c%MISR_W] ^= u[c];
    return {misr[MISR_W-2:0], 1'b0} ^ (misr[MISR_W-1] ? CFG.misr_poly[MISR_W-1:0] : '0) ^ in;
  endfunction

  // expected sequence of one test, scan enable and clock enable per cycle from A to E
  typedef struct packed {
    logic se;
    logic clk_en;
  } step_t;

  step_t expected[$];

  task automatic build_expected(int unsigned len, int unsigned div, int unsigned gap,
                                int unsigned captures, int unsigned patterns);
    expected.delete();
    for (int g = 0; g < gap; g++) expected.push_back('{1'b1, 1'b0});
    for (int k = 0; k < len * div; k++) expected.push_back('{1'b1, (k % div) == div - 1});
    for (int p = 0; p < patterns; p++) begin
      for (int g = 0; g < gap; g++) expected.push_back('{1'b0, 1'b0});
      for (int g = 0; g < captures; g++) expected.push_back('{1'b0, 1'b1});
      for (int g = 0; g < gap; g++) expected.push_back('{1'b1, 1'b0});
      for (int k = 0; k < len * div; k++) expected.push_back('{1'b1, (k % div) == div - 1});
    end
    expected.push_back('{1'b0, 1'b0});
  endtask

  // monitor of the running test
  logic active;
  logic stopping;
  logic test_dump;
  logic [NC-1:0] test_mask;
  int unsigned test_len;
  int unsigned test_patterns;
  int unsigned strobes;
  int unsigned stalls;
  int unsigned end_cycle;
  logic end_aborted;
  logic [31:0] prpg_model;
  logic [MISR_W-1:0] misr_model;

  typedef struct packed {
    logic [LEN_W-1:0] index;
    logic [NC-1:0] slice;
  } slice_t;

  slice_t dump_expected[$];

  logic   trace;

  always @(posedge clk) begin
    if (trace)
      $display(
          "%0d act %b se %b ce %b end %b ab %b exp %0d str %0d ph %s",
          cycle,
          active,
          seg_se,
          seg_clk_en,
          end_evt,
          aborted,
          expected.size(),
          strobes,
          u_seq.phase_q.name()
      );
    if (active) begin
      if ((seg_se & ~(NSEG'(1) << test_seg)) != '0 || (seg_clk_en & ~(NSEG'(1) << test_seg)) != '0) begin
        $error("cycle %0d: segment output of a segment not under test", cycle);
        errors++;
      end

      if (stopping) begin
        if (seg_se != '0 || seg_clk_en != '0 || !end_evt || !aborted) begin
          $error("cycle %0d: abort did not end the test (se %b clk_en %b end %b aborted %b)",
                 cycle, seg_se, seg_clk_en, end_evt, aborted);
          errors++;
        end
        active <= 1'b0;
        end_cycle <= cycle;
        end_aborted <= 1'b1;
      end else if (expected.size() == 0) begin
        $error("cycle %0d: monitor ran past the end", cycle);
        errors++;
        active <= 1'b0;
      end else if (expected[0].se && expected[0].clk_en && seg_se[test_seg] && !seg_clk_en[test_seg] &&
                   test_dump && strobes >= test_patterns * test_len) begin
        stalls++;
        if (abort) stopping <= 1'b1;
      end else begin
        if (expected[0] != {seg_se[test_seg], seg_clk_en[test_seg]}) begin
          $error("cycle %0d: se/clk_en %b%b, expected %b%b (%0d steps left)", cycle,
                 seg_se[test_seg], seg_clk_en[test_seg], expected[0].se, expected[0].clk_en,
                 expected.size());
          errors++;
        end
        if (expected.size() == 1) begin
          if (!end_evt || aborted) begin
            $error("cycle %0d: end %b aborted %b at E", cycle, end_evt, aborted);
            errors++;
          end
          active <= 1'b0;
          end_cycle <= cycle;
          end_aborted <= 1'b0;
        end else if (end_evt) begin
          $error("cycle %0d: end before E", cycle);
          errors++;
        end
        void'(expected.pop_front());

        if (seg_se[test_seg] && seg_clk_en[test_seg]) begin
          if (scan_in !== shifter(prpg_model)) begin
            $error("cycle %0d: strobe %0d scan-in %h, expected %h", cycle, strobes, scan_in,
                   shifter(prpg_model));
            errors++;
          end
          prpg_model = prpg_next(prpg_model);
          if (strobes >= test_len)
            misr_model = misr_next(misr_model, scan_out[test_seg] & ~test_mask);
          if (test_dump && strobes >= test_patterns * test_len) begin
            dump_expected.push_back('{LEN_W'(strobes - test_patterns * test_len),
                                    scan_out[test_seg] & ~test_mask});
          end
          strobes++;
          if (abort) stopping <= 1'b1;
        end
      end
    end
  end

  // signature
  int unsigned sig_count;
  int unsigned sig_cycle;
  logic [MAX_SIG_W-1:0] sig_seen;
  logic match_seen;

  always @(posedge clk) begin
    if (sig_valid) begin
      sig_count++;
      sig_cycle  = cycle;
      sig_seen   = signature;
      match_seen = sig_match;
    end
  end

  // dump reader with random delays
  logic pop_enable;
  int unsigned pop_delay_max;
  int unsigned pop_wait;
  int unsigned popped;

  always @(posedge clk) begin
    if (pop) begin
      pop <= 1'b0;
    end else if (pop_enable && head.valid) begin
      if (pop_wait != 0) begin
        pop_wait--;
      end else begin
        if (dump_expected.size() == 0) begin
          $error("cycle %0d: dump slice %0d that was never strobed", cycle, head.index);
          errors++;
        end else if (head.index != dump_expected[0].index ||
                     head.slice != MAX_NC'(dump_expected[0].slice)) begin
          $error("cycle %0d: dump head %0d %h, expected %0d %h", cycle, head.index, head.slice,
                 dump_expected[0].index, dump_expected[0].slice);
          errors++;
        end
        if (dump_expected.size() != 0) void'(dump_expected.pop_front());
        popped++;
        pop <= 1'b1;
        pop_wait = $urandom_range(pop_delay_max);
      end
    end
  end

  // one test
  task automatic run_test(int unsigned seg, int unsigned len, int unsigned div, int unsigned gap,
                          logic loc, int unsigned patterns, logic dump, int abort_at,
                          logic abort_stalled, logic use_model_sig);
    logic [31:0] seed;
    logic [MAX_NC-1:0] mask;
    logic [MAX_SIG_W-1:0] expected_sig;
    int unsigned start;
    int unsigned waited;

    seed = $urandom;
    if (seed == 0) seed = 1;
    mask = {$urandom, $urandom};
    if ($urandom_range(3) == 0) mask = '0;
    expected_sig = {$urandom, $urandom};

    // a model run first gives the signature to match
    if (use_model_sig) begin
      run_once(seg, len, div, gap, loc, patterns, 1'b0, -1, 1'b0, seed, mask, expected_sig);
      expected_sig = MAX_SIG_W'(misr_model);
    end
    run_once(seg, len, div, gap, loc, patterns, dump, abort_at, abort_stalled, seed, mask,
             expected_sig);
  endtask

  task automatic run_once(int unsigned seg, int unsigned len, int unsigned div, int unsigned gap,
                          logic loc, int unsigned patterns, logic dump, int abort_at,
                          logic abort_stalled, logic [31:0] seed, logic [MAX_NC-1:0] mask,
                          logic [MAX_SIG_W-1:0] expected_sig);
    int unsigned start;
    int unsigned waited;

    test_seg = seg;
    for (int c = 0; c < NC; c++) begin
      chain_len[c] = (c % 3 == 1 && len > 1) ? len - 1 : len;
      if (c % 7 == 5 && len > 2) chain_len[c] = len / 2;
    end
    for (int i = 0; i < LMAX; i++) cells[i] = NC'(seed * (i + 1)) ^ NC'(i);

    build_expected(len, div, gap, loc ? 2 : 1, patterns);
    test_dump = dump;
    test_mask = mask[NC-1:0];
    test_len = len;
    test_patterns = patterns;
    strobes = 0;
    stalls = 0;
    stopping = 1'b0;
    prpg_model = seed;
    misr_model = '0;
    sig_count = 0;
    popped = 0;
    dump_expected.delete();

    // command in cycle I+4
    @(posedge clk);
    cmd <= '{
        valid: 1'b1,
        seg: SEG_IDX_W'(seg),
        len: LEN_W'(len),
        div: DIV_W'(div),
        gap: GAP_W'(gap),
        loc: loc,
        patterns: PAT_W'(patterns),
        dump: dump,
        seed: seed,
        mask: mask,
        signature: expected_sig
    };
    @(posedge clk);
    cmd <= '0;
    active <= 1'b1;
    start  = cycle;

    // abort at a given cycle after A, or once the unload has stalled for a while
    waited = 0;
    do begin
      if (abort_at >= 0 && waited == abort_at) abort <= 1'b1;
      if (abort_stalled && stalls >= 3) abort <= 1'b1;
      @(posedge clk);
      waited++;
    end while (active && waited < TIMEOUT);
    abort <= 1'b0;
    if (active) begin
      $error("test on segment %0d did not end", seg);
      errors++;
      active <= 1'b0;
    end

    // signature two or three cycles on, never for an abort that stopped early
    repeat (5) @(posedge clk);
    if (!end_aborted) begin
      if (sig_count != 1 || sig_cycle < end_cycle || sig_cycle > end_cycle + 3) begin
        $error("signature valid %0d times, last in E+%0d", sig_count, sig_cycle - end_cycle);
        errors++;
      end
      if (sig_seen != MAX_SIG_W'(misr_model)) begin
        $error("signature %h, expected %h", sig_seen, misr_model);
        errors++;
      end
      if (match_seen != (misr_model == expected_sig[MISR_W-1:0])) begin
        $error("match %b, signatures %h and %h", match_seen, misr_model, expected_sig);
        errors++;
      end
    end

    // dump slices drain, or a flush after an abort
    if (dump && end_aborted) begin
      @(posedge clk);
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      if (!dump_empty || head.valid) begin
        $error("dump fifo not empty after the flush");
        errors++;
      end
      dump_expected.delete();
    end else if (dump) begin
      pop_enable = 1'b1;
      waited = 0;
      while ((!dump_empty || dump_expected.size() != 0) && waited < TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (popped != len || dump_expected.size() != 0) begin
        $error("dump read %0d slices of %0d", popped, len);
        errors++;
      end
    end

    // the unload of a dump run may only stretch, every other test keeps its length
    if (!dump && stalls != 0) begin
      $error("%0d stalls outside a dump run", stalls);
      errors++;
    end
    if (!end_aborted && strobes != (patterns + 1) * len) begin
      $error("%0d strobes, expected %0d", strobes, (patterns + 1) * len);
      errors++;
    end
    total_stalls += stalls;
    if (end_aborted) total_aborted++;
    else if (match_seen) total_matched++;
    repeat ($urandom_range(3)) @(posedge clk);
  endtask

  int unsigned divs[4] = '{1, 2, 4, 8};
  int unsigned seed_arg;
  int unsigned tests;

  initial begin
    errors = 0;
    tests = 0;
    total_stalls = 0;
    total_aborted = 0;
    total_matched = 0;
    cycle = 0;
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed_arg));
    rst_n = 1'b0;
    cmd = '0;
    abort = 1'b0;
    pop = 1'b0;
    flush = 1'b0;
    active = 1'b0;
    stopping = 1'b0;
    end_aborted = 1'b0;
    pop_enable = 1'b0;
    pop_delay_max = 0;
    pop_wait = 0;
    test_seg = 0;
    for (int c = 0; c < NC; c++) chain_len[c] = 1;
    for (int i = 0; i < LMAX; i++) cells[i] = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // pattern length for every divider and capture count
    foreach (divs[d]) begin
      for (int captures = 1; captures <= 2; captures++) begin
        for (int len = 1; len <= 5; len += 2) begin
          run_test($urandom_range(NSEG - 1), len, divs[d], $urandom_range(1, 7), captures == 2,
                   $urandom_range(1, 3), 1'b0, -1, 1'b0, len == 3);
          tests++;
        end
      end
    end

    // random settings, every fourth test matching
    repeat (40) begin
      run_test($urandom_range(NSEG - 1), $urandom_range(1, LMAX), divs[$urandom_range(3)],
               $urandom_range(1, 7), $urandom_range(1), $urandom_range(1, 4), 1'b0, -1, 1'b0,
               $urandom_range(3) == 0);
      tests++;
    end

    // dump runs, the reader quick and slow
    for (int slow = 0; slow <= 3; slow++) begin
      repeat (4) begin
        pop_enable = 1'b1;
        pop_delay_max = slow * slow * 3;
        run_test($urandom_range(NSEG - 1), $urandom_range(1, LMAX), divs[$urandom_range(3)],
                 $urandom_range(1, 7), $urandom_range(1), $urandom_range(1, 3), 1'b1, -1, 1'b0,
                 1'b0);
        tests++;
      end
    end
    pop_enable = 1'b0;

    // aborts anywhere in a test
    repeat (30) begin
      int unsigned len;
      int unsigned div;
      int unsigned gap;
      int unsigned patterns;
      len = $urandom_range(1, 8);
      div = divs[$urandom_range(3)];
      gap = $urandom_range(1, 7);
      patterns = $urandom_range(1, 3);
      run_test($urandom_range(NSEG - 1), len, div, gap, $urandom_range(1), patterns, 1'b0,
               $urandom_range((patterns + 1) * (len * div + 2 * gap + 2)), 1'b0, 1'b0);
      tests++;
    end

    // abort of a dump unload held back by a full fifo
    repeat (4) begin
      pop_enable = 1'b0;
      run_test($urandom_range(NSEG - 1), $urandom_range(8, LMAX), divs[$urandom_range(3)],
               $urandom_range(1, 7), $urandom_range(1), $urandom_range(1, 2), 1'b1, -1, 1'b1, 1'b0);
      tests++;
    end

    // abort of a dump unload that is not held back
    repeat (4) begin
      pop_enable = 1'b1;
      pop_delay_max = 0;
      run_test($urandom_range(NSEG - 1), 3, 8, 2, 1'b0, 1, 1'b1, 2 + 24 + 4 + 12, 1'b0, 1'b0);
      tests++;
    end
    pop_enable = 1'b0;

    $display("tb_lbist_seq: %0d chains, %0d stall cycles, %0d aborted, %0d matched", NC,
             total_stalls, total_aborted, total_matched);
    if (errors == 0) $display("tb_lbist_seq: %0d tests PASS", tests);
    else $display("tb_lbist_seq: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
