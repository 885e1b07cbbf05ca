module tb_tt_bench #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    parameter string NAME = "8x4",
    parameter int unsigned RANDOM_CYCLES = 20000,
    parameter int unsigned DEFECT_LO = 0,
    parameter int unsigned DEFECT_HI = 7
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import cmb_pkg::*;

  localparam int unsigned AW = addr_width(DEPTH);
  localparam int unsigned PW = WIDTH + 1;
  localparam int unsigned WORD_BUDGET = 12;
  localparam int unsigned PASS_LIMIT = 32768;

  localparam cmb_cfg_t CFG = '{
      num_hist: 1,
      num_hash: 0,
      num_huff: 0,
      hist_depth: DEPTH,
      hash_depth: 8,
      huff_depth: 8,
      hist_width: WIDTH,
      hash_width: 4,
      huff_width: 4,
      max_active: 1,
      fail_store: 8,
      prog_depth: 16,
      idcode: 32'h1CB0_0001
  };

  typedef logic [PW-1:0] pword_t;
  typedef logic [WIDTH-1:0] lword_t;

  typedef struct packed {
    logic          re;
    logic [AW-1:0] addr;
  } rd_req_t;

  typedef struct packed {
    logic             we;
    logic [AW-1:0]    addr;
    logic [WIDTH-1:0] data;
  } eng_wr_req_t;

  typedef struct packed {
    logic           we;
    logic [AW-1:0]  addr;
    logic [WIDTH:0] data;
  } mem_wr_req_t;

  typedef enum int {
    TR_OFF,
    TR_RANDOM,
    TR_ALTERNATE
  } traffic_e;

  // word engine states as numbered in the RTL, read only to time directed stimulus
  localparam int S_IDLE = 0;
  localparam int S_R1 = 1;
  localparam int S_CAPTURE = 2;
  localparam int S_W1 = 3;
  localparam int S_R2 = 4;
  localparam int S_W2 = 5;

  // collar
  logic                         rst_n;
  cmb_mode_e                    mode;
  cmb_remap_t                   remap;
  rd_req_t                      eng_rd;
  eng_wr_req_t                  eng_wr;
  rd_req_t                      mem_rd;
  mem_wr_req_t                  mem_wr;
  lword_t                       eng_rdata;
  pword_t                       mem_rdata;
  logic                         eng_re;
  logic          [AW-1:0]       eng_raddr;
  logic                         eng_we;
  logic          [AW-1:0]       eng_waddr;
  lword_t                       eng_wdata;
  logic                         tt_start;
  logic          [AW-1:0]       tt_addr;
  logic          [AW-1:0]       tt_last;
  logic                         tt_stop;
  logic                         tt_idle;
  logic                         tt_done;
  logic                         tt_skip;
  logic                         tt_fail;
  cmb_fail_rec_t                tt_rec;

  // sweep control
  logic                         sweep;
  logic          [   4:0]       target;
  logic                         target_go;
  logic          [AW-1:0]       lo;
  logic          [AW-1:0]       hi;
  logic          [   0:0]       block;
  logic          [   0:0]       sw_sel;
  logic          [   0:0]       sw_start;
  logic          [AW-1:0]       sw_addr;
  logic          [AW-1:0]       sw_last;
  logic          [   0:0]       sw_stop;
  logic                         sw_active;
  logic          [   4:0]       sw_macro;
  logic          [AW-1:0]       sw_word;
  logic          [   0:0][15:0] sw_passes;
  logic          [   0:0][ 7:0] sw_skips;
  logic          [   0:0][ 7:0] sw_fails;
  logic                         sw_fail_evt;
  logic                         sw_pass_evt;
  cmb_fail_rec_t                sw_rec;
  logic          [   4:0]       sw_rec_macro;

  // direct control of the word engine, bypassing the sweep
  logic                         direct;
  logic                         d_sel;
  logic                         d_start;
  logic          [AW-1:0]       d_addr;
  logic          [AW-1:0]       d_last;
  logic                         d_stop;

  assign eng_rd   = '{re: eng_re, addr: eng_raddr};
  assign eng_wr   = '{we: eng_we, addr: eng_waddr, data: eng_wdata};
  assign mode     = (direct ? d_sel : sw_sel[0]) ? MODE_TRANSP : MODE_FUNC;
  assign tt_start = direct ? d_start : sw_start[0];
  assign tt_addr  = direct ? d_addr : sw_addr;
  assign tt_last  = direct ? d_last : sw_last;
  assign tt_stop  = direct ? d_stop : sw_stop[0];

  /* verilator lint_off PINCONNECTEMPTY */
  cmb_collar_2p #(
      .CFG         (CFG),
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .eng_rd_req_t(rd_req_t),
      .eng_wr_req_t(eng_wr_req_t),
      .mem_rd_req_t(rd_req_t),
      .mem_wr_req_t(mem_wr_req_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .mode_i     (mode),
      .remap_i    (remap),
      .op_i       ('0),
      .cmp_mask_i ('0),
      .clr_i      (1'b0),
      .cap_load_i (1'b0),
      .eng_rd_i   (eng_rd),
      .eng_rdata_o(eng_rdata),
      .eng_wr_i   (eng_wr),
      .mem_rd_o   (mem_rd),
      .mem_rdata_i(mem_rdata),
      .mem_wr_o   (mem_wr),
      .rec_o      (),
      .cap_o      (),
      .fail_flag_o(),
      .fail_cnt_o (),
      .proto_err_o(),
      .tt_start_i (tt_start),
      .tt_addr_i  (tt_addr),
      .tt_last_i  (tt_last),
      .tt_stop_i  (tt_stop),
      .tt_in_word_o(),
      .tt_idle_o  (tt_idle),
      .tt_done_o  (tt_done),
      .tt_skip_o  (tt_skip),
      .tt_fail_o  (tt_fail),
      .tt_rec_o   (tt_rec)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  cmb_transparent #(
      .CFG(CFG)
  ) u_sweep (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sweep_i    (sweep),
      .target_i   (target),
      .target_go_i(target_go),
      .lo_i       (lo),
      .hi_i       (hi),
      .mem_ready_i(1'b1),
      .block_i    (block),
      .sel_o      (sw_sel),
      .tt_start_o (sw_start),
      .tt_addr_o  (sw_addr),
      .tt_last_o  (sw_last),
      .tt_stop_o  (sw_stop),
      .tt_idle_i  (tt_idle || direct),
      .tt_done_i  (tt_done && !direct),
      .tt_skip_i  (tt_skip),
      .tt_fail_i  (tt_fail),
      .tt_rec_i   (tt_rec),
      .active_o   (sw_active),
      .macro_o    (sw_macro),
      .word_o     (sw_word),
      .passes_o   (sw_passes),
      .skips_o    (sw_skips),
      .fails_o    (sw_fails),
      .fail_evt_o (sw_fail_evt),
      .pass_evt_o (sw_pass_evt),
      .rec_o      (sw_rec),
      .rec_macro_o(sw_rec_macro)
  );

  cmb_sram_2p_model #(
      .DEPTH(DEPTH),
      .PW   (PW),
      .AW   (AW)
  ) u_mem (
      .clk_i  (clk),
      .re_i   (mem_rd.re),
      .raddr_i(mem_rd.addr),
      .rdata_o(mem_rdata),
      .we_i   (mem_wr.we),
      .waddr_i(mem_wr.addr),
      .wdata_i(mem_wr.data)
  );

  int cycle;

  // helpers
  function automatic pword_t to_phys(lword_t word, cmb_remap_t map);
    pword_t phys;
    phys[WIDTH] = word[WIDTH-1];
    for (int j = 0; j < int'(WIDTH); j++) begin
      if (map.col_valid && int'(map.col) <= j) phys[j+1] = word[j];
      else phys[j] = word[j];
    end
    if (map.col_valid && int'(map.col) < int'(WIDTH)) phys[map.col] = word[map.col];
    return phys;
  endfunction

  function automatic lword_t to_logical(pword_t phys, cmb_remap_t map);
    lword_t word;
    for (int j = 0; j < int'(WIDTH); j++) begin
      word[j] = (map.col_valid && int'(map.col) <= j) ? phys[j+1] : phys[j];
    end
    return word;
  endfunction

  // physical column of logical bit j
  function automatic int column_of(int j, cmb_remap_t map);
    return (map.col_valid && int'(map.col) <= j) ? j + 1 : j;
  endfunction

  function automatic int spare_of(int row, cmb_remap_t map);
    if (map.row0_valid && int'(map.row0) == row) return 0;
    if (map.row1_valid && int'(map.row1) == row) return 1;
    return -1;
  endfunction

  function automatic pword_t stored_row(int row);
    int k;
    k = spare_of(row, remap);
    if (k >= 0) return dut.u_spare.rows_q[k];
    return u_mem.peek(row);
  endfunction

  function automatic lword_t random_word();
    lword_t word;
    for (int j = 0; j < int'(WIDTH); j++) word[j] = 1'($urandom);
    return word;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic int tt_state();
    return int'(dut.u_core.g_tt.u_tt.state_q);
  endfunction

  function automatic int tt_word();
    return int'(dut.u_core.g_tt.u_tt.word_q);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%s: %s (cycle %0d)", NAME, what, cycle);
  endtask

  // shadow of the engine's writes; rows with an injected defect are not checked
  lword_t        shadow        [DEPTH];
  bit            faulty        [DEPTH];
  bit            rd_pending;
  lword_t        rd_expected;
  int            rd_row;
  int            eng_reads;
  int            hold_reads;
  int            tester_reads;
  int            tester_writes;
  int            words_done;
  int            words_skipped;
  int            words_failed;
  cmb_fail_rec_t seen_recs     [    $];

  initial begin
    errors = 0;
    done   = 1'b0;
    cycle  = 0;
  end

  // monitor, sampled in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;

      // read data of the previous cycle's engine read
      if (rd_pending && eng_rdata !== rd_expected) begin
        fail($sformatf(
             "engine read of row %0d returned %h, last write %h", rd_row, eng_rdata, rd_expected));
      end
      rd_pending = 1'b0;

      // every engine access reaches the macro in its own cycle
      if (eng_re) begin
        if (!(mem_rd.re === 1'b1 && mem_rd.addr == eng_raddr)) begin
          fail($sformatf("engine read of row %0d did not reach the macro", eng_raddr));
        end
        eng_reads++;
        if (!faulty[eng_raddr]) begin
          rd_pending  = 1'b1;
          rd_expected = shadow[eng_raddr];
          rd_row      = int'(eng_raddr);
        end
        if (tt_word() == int'(eng_raddr) && tt_state() inside {S_W1, S_R2, S_W2}) hold_reads++;
      end
      if (eng_we) begin
        if (!(mem_wr.we === 1'b1 && mem_wr.addr == eng_waddr && to_logical(
                mem_wr.data, remap
            ) == eng_wdata)) begin
          fail($sformatf("engine write of row %0d did not reach the macro", eng_waddr));
        end
        shadow[eng_waddr] = eng_wdata;
      end

      // tester ops
      if (mem_rd.re && !eng_re) begin
        tester_reads++;
        if (mode != MODE_TRANSP) fail("macro read outside transparent mode");
      end
      if (mem_wr.we && !eng_we) begin
        tester_writes++;
        if (mode != MODE_TRANSP) fail("macro write outside transparent mode");
      end

      // word results
      if (tt_done) begin
        words_done++;
        if (tt_skip) words_skipped++;
        if (tt_fail) words_failed++;
      end
      if (sw_fail_evt) seen_recs.push_back(sw_rec);
    end
  end

  // engine traffic
  traffic_e traffic;
  int       read_percent;
  int       write_percent;
  int       hit_percent;
  int       write_phase;

  // rows near the word under test with hit_percent, else any row, never the word under test
  // while avoid_word is set
  bit       avoid_word;

  function automatic logic [AW-1:0] pick_row();
    int row;
    if (chance(hit_percent)) row = tt_word() + int'($urandom_range(1));
    else row = int'($urandom_range(DEPTH - 1));
    row = row % int'(DEPTH);
    if (avoid_word && row == tt_word()) row = (row + 1) % int'(DEPTH);
    return AW'(row);
  endfunction

  always @(posedge clk) begin
    #1;
    case (traffic)
      TR_RANDOM: begin
        eng_re    = chance(read_percent);
        eng_raddr = pick_row();
        eng_we    = chance(write_percent);
        eng_waddr = pick_row();
        eng_wdata = random_word();
      end
      TR_ALTERNATE: begin
        eng_re    = cycle[0];
        eng_raddr = pick_row();
        eng_we    = cycle[0] ^ write_phase[0];
        eng_waddr = pick_row();
        eng_wdata = random_word();
      end
      default: ;
    endcase
  end

  // directed cycle: drive both engine ports for one cycle
  task automatic step(bit re, int raddr, bit we, int waddr, lword_t wdata);
    @(posedge clk);
    #1;
    eng_re    = re;
    eng_raddr = AW'(raddr);
    eng_we    = we;
    eng_waddr = AW'(waddr);
    eng_wdata = wdata;
  endtask

  task automatic idle_cycles(int n);
    repeat (n) step(0, 0, 0, 0, '0);
  endtask

  // a row other than the one given, for keeping a port busy
  function automatic int other_row(int row);
    return (row + 1 + int'($urandom_range(DEPTH - 2))) % int'(DEPTH);
  endfunction

  task automatic preload();
    traffic = TR_OFF;
    for (int r = 0; r < int'(DEPTH); r++) step(0, 0, 1, r, random_word());
    idle_cycles(2);
  endtask

  // every row holds the last engine write
  task automatic check_contents(string when);
    int bad;
    bad = 0;
    for (int r = 0; r < int'(DEPTH); r++) begin
      if (!faulty[r] && to_logical(stored_row(r), remap) !== shadow[r]) begin
        bad++;
        if (bad <= 4) begin
          fail($sformatf(
               "%s: row %0d holds %h, last engine write %h",
               when,
               r,
               to_logical(
                   stored_row(r), remap
               ),
               shadow[r]
               ));
        end
      end
    end
  endtask

  task automatic set_remap(cmb_remap_t map);
    traffic = TR_OFF;
    idle_cycles(1);
    remap = map;
    preload();
  endtask

  // one word through the word engine, started directly
  // leaves the caller in the cycle of the start
  task automatic start_words(int first, int last);
    step(0, 0, 0, 0, '0);
    d_sel = 1'b1;
    step(0, 0, 0, 0, '0);
    d_addr  = AW'(first);
    d_last  = AW'(last);
    d_start = 1'b1;
  endtask

  task automatic wait_idle(int limit, string what);
    int n;
    n = 0;
    while (!tt_idle) begin
      @(posedge clk);
      #1;
      n++;
      if (n > limit) begin
        fail($sformatf("%s: word engine not idle after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  task automatic leave_direct();
    @(posedge clk);
    #1;
    d_sel  = 1'b0;
    d_stop = 1'b0;
  endtask

  // (c) engine ops of the word under test at every cycle of the hold window
  task automatic window_case(int row, bit write, int offset, output bit in_window);
    int t;
    int r2_at;
    int w2_at;
    int w1_at;
    bit injected;
    lword_t data;
    traffic = TR_OFF;
    start_words(row, row);
    w1_at    = -1;
    r2_at    = -1;
    w2_at    = -1;
    injected = 1'b0;
    in_window = 1'b0;
    for (t = 0; t < 60; t++) begin
      bit re, we;
      int raddr, waddr;
      int state;
      int k;
      @(posedge clk);
      #1;
      d_start = 1'b0;
      if (tt_idle) break;
      state = tt_state();
      re = 1'b0;
      we = 1'b0;
      raddr = other_row(row);
      waddr = other_row(row);
      data = random_word();
      k = (w1_at < 0) ? -1 : t - w1_at;

      // two busy cycles on the read port after W1 and on the write port after R2
      if (state == S_R2 && k >= 1 && k <= 2) re = 1'b1;
      if (state == S_W2 && r2_at >= 0 && t - r2_at <= 2) we = 1'b1;

      // the op under test
      if (!injected && state == S_W1 && offset == 0 && !write) begin
        re = 1'b1;
        raddr = row;
        injected = 1'b1;
        in_window = 1'b1;
      end
      if (!injected && k == offset && k >= 0) begin
        injected = 1'b1;
        if (write) begin
          we = 1'b1;
          waddr = row;
        end else begin
          re = 1'b1;
          raddr = row;
        end
        in_window = state inside {S_R2, S_W2} || (state == S_W1 && !we);
      end

      eng_re    = re;
      eng_raddr = AW'(raddr);
      eng_we    = we;
      eng_waddr = AW'(waddr);
      eng_wdata = data;

      if (state == S_W1 && !we && w1_at < 0) w1_at = t;
      if (state == S_R2 && !re && r2_at < 0) r2_at = t;
      if (state == S_W2 && !we && w2_at < 0) w2_at = t;
    end
    idle_cycles(1);
    wait_idle(100, "window case");
    leave_direct();
  endtask

  task automatic window_tests();
    int row;
    bit in_window;
    int inside_reads;
    int inside_writes;
    int done_before;
    inside_reads  = 0;
    inside_writes = 0;
    for (int pass = 0; pass < 2; pass++) begin
      // the second pass takes a remapped row
      row = (pass == 0) ? int'(DEPTH) / 2 + 1 : int'(remap.row0);
      for (int offset = 0; offset <= 9; offset++) begin
        done_before = words_done;
        window_case(row, 1'b0, offset, in_window);
        if (in_window) inside_reads++;
        if (words_done != done_before + 1)
          fail($sformatf("read offset %0d: word not reported", offset));
        check_contents($sformatf("read at window offset %0d", offset));
      end
      for (int offset = 1; offset <= 9; offset++) begin
        done_before = words_done;
        window_case(row, 1'b1, offset, in_window);
        if (in_window) inside_writes++;
        if (words_done != done_before + 1)
          fail($sformatf("write offset %0d: word not reported", offset));
        check_contents($sformatf("write at window offset %0d", offset));
      end
    end
    $display(
        "%s: hold window: %0d engine reads and %0d engine writes of the word inside the window",
        NAME, inside_reads, inside_writes);
    if (inside_reads < 14 || inside_writes < 10) fail("hold window offsets not covered");
  endtask

  // (d) aborts: each attempt is hit at a different step, four in a row skip the word
  task automatic abort_case(int row, int aborts, output bit skipped, output int attempts);
    int hits;
    int t;
    int steps[4];
    int since;
    int prev_state;
    bit hit_in_attempt;
    int skipped_before;
    steps = '{0, 1, 2, 4};
    skipped_before = words_skipped;
    hit_in_attempt = 1'b0;
    traffic = TR_OFF;
    hits = 0;
    attempts = 0;
    since = 0;
    prev_state = S_IDLE;
    start_words(row, row);
    for (t = 0; t < 200; t++) begin
      int state;
      bit we;
      @(posedge clk);
      #1;
      d_start = 1'b0;
      if (tt_idle) break;
      state = tt_state();
      if (state == S_R1 && prev_state != S_R1) begin
        attempts++;
        since = 0;
        hit_in_attempt = 1'b0;
      end else begin
        since++;
      end
      prev_state = state;
      we = (hits < aborts) && !hit_in_attempt && state != S_IDLE && since == steps[hits%4];
      if (we) begin
        hits++;
        hit_in_attempt = 1'b1;
      end
      eng_re    = 1'b0;
      eng_we    = we;
      eng_waddr = AW'(row);
      eng_wdata = random_word();
    end
    idle_cycles(4);
    wait_idle(100, "abort case");
    skipped = words_skipped > skipped_before;
    leave_direct();
  endtask

  task automatic abort_tests();
    bit skipped;
    int attempts;
    int done_before;
    for (int aborts = 0; aborts <= 4; aborts++) begin
      done_before = words_done;
      abort_case(int'(DEPTH) - 2, aborts, skipped, attempts);
      if (words_done != done_before + 1) fail($sformatf("%0d aborts: word not reported", aborts));
      if (skipped != (aborts == 4)) fail($sformatf("%0d aborts: skip flag %0d", aborts, skipped));
      if (attempts != ((aborts == 4) ? 4 : aborts + 1)) begin
        fail($sformatf("%0d aborts: %0d attempts", aborts, attempts));
      end
      check_contents($sformatf("%0d aborts", aborts));
    end
    $display("%s: aborts: retried after 1 to 3 aborts, skipped after 4", NAME);
  endtask

  // (e) a stop raised at each step of a word
  task automatic stop_case(int row, int at_state, bit at_accept, output bit ran_on);
    int t;
    bit stopped;
    int done_before;
    traffic = TR_OFF;
    done_before = words_done;
    stopped = 1'b0;
    start_words(row, int'(DEPTH) - 1);
    for (t = 0; t < 100; t++) begin
      int state;
      bit busy;
      @(posedge clk);
      #1;
      d_start = 1'b0;
      if (tt_idle) break;
      state = tt_state();

      // hold the port of the op a few cycles, so that a stop can meet a pending offer
      busy = !stopped && !at_accept && state == at_state;
      eng_re = busy && state inside {S_R1, S_R2};
      eng_raddr = AW'(other_row(row));
      eng_we = busy && state inside {S_W1, S_W2};
      eng_waddr = AW'(other_row(row));
      eng_wdata = random_word();
      if (!stopped && state == at_state) begin
        d_stop  = 1'b1;
        stopped = 1'b1;
      end
    end
    idle_cycles(4);
    ran_on = (words_done == done_before + 1);
    leave_direct();
  endtask

  task automatic stop_tests();
    bit ran_on;
    int steps[5];
    string names[5];
    steps = '{S_R1, S_CAPTURE, S_W1, S_R2, S_W2};
    names = '{"R1", "R1 data", "W1", "R2", "W2"};
    for (int i = 0; i < 5; i++) begin
      for (int accept = 0; accept < 2; accept++) begin
        bit expect_run_on;
        if (steps[i] == S_CAPTURE && accept == 0) continue;
        stop_case(3, steps[i], accept[0], ran_on);
        expect_run_on = (steps[i] == S_R2 || steps[i] == S_W2 || (steps[i] == S_W1 && accept == 1));
        if (ran_on != expect_run_on) begin
          fail($sformatf(
               "stop at %s (%s): word %s",
               names[i],
               accept ? "accepted" : "pending",
               ran_on ? "ran on" : "dropped"
               ));
        end
        check_contents($sformatf("stop at %s", names[i]));
      end
    end
    $display("%s: stops: dropped before W1 acceptance, ran on to W2 after it", NAME);
  endtask

  // (e) software clears SWEEP after W1 was accepted
  task automatic sweep_clear_after_w1();
    int row;
    int done_before;
    int t;
    lword_t kept;
    traffic = TR_OFF;
    lo = AW'(2);
    hi = AW'(DEPTH - 1);
    done_before = words_done;
    @(posedge clk);
    #1;
    sweep = 1'b1;
    eng_re = 1'b0;
    eng_we = 1'b0;

    // wait for the first word's W1, then clear SWEEP with R2 held off
    t = 0;
    while (!(tt_state() == S_W1) && t < 100) begin
      @(posedge clk);
      #1;
      t++;
    end
    row  = tt_word();
    kept = shadow[row];
    @(posedge clk);
    #1;
    sweep = 1'b0;
    eng_re = 1'b1;
    eng_raddr = AW'(other_row(row));
    @(posedge clk);
    #1;
    eng_re = 1'b0;
    t = 0;
    while (sw_active && t < 100) begin
      @(posedge clk);
      #1;
      t++;
    end
    idle_cycles(2);
    if (sw_active || sw_sel[0]) fail("sweep still active after SWEEP was cleared");
    if (words_done != done_before + 1)
      fail("word under test did not run on to W2 after SWEEP cleared");
    if (to_logical(stored_row(row), remap) !== kept) fail("macro lost D after SWEEP cleared");
    check_contents("SWEEP cleared after W1");
    $display("%s: SWEEP cleared after W1: word %0d ran on to W2 and kept its data", NAME, row);
  endtask

  // one pass by the sweep, returns its cycles
  task automatic sweep_pass(int first, int last, output int cycles);
    int limit;
    lo = AW'(first);
    hi = AW'(last);
    limit = 40 * (last - first + 1) + 100;
    cycles = 0;
    @(posedge clk);
    #1;
    sweep = 1'b1;
    while (!sw_pass_evt && cycles < limit) begin
      @(posedge clk);
      #1;
      cycles++;
    end
    sweep = 1'b0;
    if (cycles >= limit) fail($sformatf("pass over %0d to %0d did not end", first, last));
    while (sw_active && cycles < limit + 200) begin
      @(posedge clk);
      #1;
    end
  endtask

  // (g) pass time under engine load
  task automatic timing_tests();
    int cycles;
    int words;
    string labels[3];
    labels = '{
        "50% random idle slots",
        "alternating, ports in phase",
        "alternating, ports out of phase"
    };
    words = int'(DEPTH);
    for (int i = 0; i < 3; i++) begin
      read_percent  = 50;
      write_percent = 50;
      hit_percent   = 0;
      write_phase   = i - 1;
      traffic       = (i == 0) ? TR_RANDOM : TR_ALTERNATE;
      avoid_word    = 1'b1;
      sweep_pass(0, words - 1, cycles);
      traffic    = TR_OFF;
      avoid_word = 1'b0;
      idle_cycles(2);
      $display("%s: pass over %0d words, %s: %0d cycles, %0.2f a word (budget %0d cycles%s)", NAME,
               words, labels[i], cycles, real'(cycles) / real'(words), WORD_BUDGET * words,
               (words == 2048) ? $sformatf(", requirement %0d", PASS_LIMIT) : "");
      if (words == 2048 && cycles > int'(PASS_LIMIT)) begin
        fail($sformatf("pass over the requirement: %0d cycles", cycles));
      end
      if (words >= 64 && cycles > int'(WORD_BUDGET) * words) begin
        fail($sformatf("pass over budget: %0d cycles", cycles));
      end
      check_contents(labels[i]);
    end
  endtask

  // (f) defects found in transparent mode, expected records worked out from the defect list
  typedef struct {
    int kind;    // 0 stuck-at, 1 rising, 2 falling, 3 coupling in the word, 4 two stuck-at
    int row;
    int bit_a;
    int bit_b;
    int value;
    int effect;
  } defect_t;

  function automatic cmb_fail_rec_t expect_defect(defect_t d, lword_t data);
    pword_t stored;
    pword_t target_word;
    pword_t written;
    lword_t read_back;
    lword_t diff;
    cmb_fail_rec_t rec;
    int low;
    int count;
    stored = to_phys(data, remap);
    case (d.kind)
      0: stored[d.bit_a] = d.value[0];
      4: begin
        stored[d.bit_a] = d.value[0];
        stored[d.bit_b] = ~d.value[0];
      end
      default: ;
    endcase

    // the tester writes the complement of what R1 read
    target_word = to_phys(~to_logical(stored, remap), remap);
    written = target_word;
    case (d.kind)
      0: written[d.bit_a] = stored[d.bit_a];
      1: if (!stored[d.bit_a] && target_word[d.bit_a]) written[d.bit_a] = 1'b0;
      2: if (stored[d.bit_a] && !target_word[d.bit_a]) written[d.bit_a] = 1'b1;
      3: begin
        if (d.value == 0 ? (!stored[d.bit_a] && target_word[d.bit_a])
                         : (stored[d.bit_a] && !target_word[d.bit_a])) begin
          case (d.effect)
            0: written[d.bit_b] = ~written[d.bit_b];
            1: written[d.bit_b] = 1'b0;
            default: written[d.bit_b] = 1'b1;
          endcase
        end
      end
      4: begin
        written[d.bit_a] = stored[d.bit_a];
        written[d.bit_b] = stored[d.bit_b];
      end
      default: ;
    endcase
    read_back = to_logical(written, remap);
    diff = read_back ^ to_logical(target_word, remap);
    rec = '0;
    low = -1;
    count = 0;
    for (int j = 0; j < int'(WIDTH); j++) begin
      if (diff[j]) begin
        if (low < 0) low = j;
        count++;
      end
    end
    if (count > 0) begin
      rec.valid = 1'b1;
      rec.fail  = 1'b1;
      rec.multi = count > 1;
      rec.row   = ROW_W'(d.row);
      rec.col   = COL_W'(column_of(low, remap));
    end
    return rec;
  endfunction

  task automatic defect_tests(cmb_remap_t map);
    defect_t defects[8];
    cmb_fail_rec_t expected[$];
    int cycles;
    int span;
    int fails_before;
    span = int'(DEFECT_HI - DEFECT_LO + 1);
    set_remap(map);

    // rows of the range that are not remapped, one defect each
    begin
      int rows [$];
      int base;
      for (int r = int'(DEFECT_LO); r <= int'(DEFECT_HI); r++) begin
        if (spare_of(r, remap) < 0) rows.push_back(r);
      end
      base = int'($urandom_range(rows.size() - 1));
      for (int i = 0; i < 8; i++) begin
        defects[i].row    = rows[(base+i)%rows.size()];
        defects[i].kind   = (i < 5) ? i : int'($urandom_range(4));
        defects[i].bit_a  = int'($urandom_range(PW - 1));
        defects[i].bit_b  = (defects[i].bit_a + 1 + int'($urandom_range(PW - 2))) % int'(PW);
        defects[i].value  = int'($urandom_range(1));
        defects[i].effect = int'($urandom_range(2));
      end
      // a defect on an unused physical column is not seen, keep one on a used column
      if (remap.col_valid && defects[0].bit_a == int'(remap.col)) defects[0].bit_a = 0;
      if (!remap.col_valid && defects[0].bit_a == int'(WIDTH)) defects[0].bit_a = 0;
      for (int i = 1; i < 8; i++) begin
        for (int k = 0; k < i; k++) if (defects[k].row == defects[i].row) defects[i].row = -1;
      end
    end

    u_mem.clear_faults();
    for (int i = 0; i < 8; i++) begin
      defect_t d;
      d = defects[i];
      if (d.row < 0) continue;
      faulty[d.row] = 1'b1;
      case (d.kind)
        0: u_mem.add_stuck(d.row, d.bit_a, d.value[0]);
        1: u_mem.add_transition(d.row, d.bit_a, 1'b1);
        2: u_mem.add_transition(d.row, d.bit_a, 1'b0);
        3: u_mem.add_coupling(d.row, d.bit_a, d.row, d.bit_b, d.value, d.effect);
        default: begin
          u_mem.add_stuck(d.row, d.bit_a, d.value[0]);
          u_mem.add_stuck(d.row, d.bit_b, ~d.value[0]);
        end
      endcase
    end

    // records in row order, the order of the pass
    for (int r = int'(DEFECT_LO); r <= int'(DEFECT_HI); r++) begin
      for (int i = 0; i < 8; i++) begin
        if (defects[i].row == r) begin
          cmb_fail_rec_t rec;
          rec = expect_defect(defects[i], shadow[r]);
          if (rec.fail) expected.push_back(rec);
        end
      end
    end

    seen_recs.delete();
    fails_before = int'(sw_fails[0]);
    traffic = TR_OFF;
    sweep_pass(int'(DEFECT_LO), int'(DEFECT_HI), cycles);
    idle_cycles(2);
    if (seen_recs.size() != expected.size()) begin
      fail($sformatf("defects: %0d fail records, expected %0d", seen_recs.size(), expected.size()));
    end
    for (int i = 0; i < seen_recs.size() && i < expected.size(); i++) begin
      if (seen_recs[i].row != expected[i].row || seen_recs[i].col != expected[i].col
          || seen_recs[i].multi != expected[i].multi) begin
        fail($sformatf(
             "defects: record %0d is row %0d col %0d multi %0d, expected row %0d col %0d multi %0d",
             i,
             seen_recs[i].row,
             seen_recs[i].col,
             seen_recs[i].multi,
             expected[i].row,
             expected[i].col,
             expected[i].multi
             ));
      end
    end
    if (int'(sw_fails[0]) != fails_before + expected.size()) fail("defects: fail count");
    $display("%s: defects (column entry %0s): %0d fail records as expected", NAME,
             remap.col_valid ? "valid" : "none", expected.size());

    // repair the cells and reload
    u_mem.clear_faults();
    for (int r = 0; r < int'(DEPTH); r++) faulty[r] = 1'b0;
    preload();
  endtask

  // (a), (b), (h) under random traffic while the sweep runs
  task automatic random_tests(int cycles, int hit);
    int passes_before;
    int reads_before;
    int hold_before;
    reads_before  = eng_reads;
    hold_before   = hold_reads;
    traffic       = TR_RANDOM;
    read_percent  = 60;
    write_percent = 40;
    hit_percent   = hit;
    lo            = '0;
    hi            = AW'(DEPTH - 1);
    passes_before = int'(sw_passes[0]);
    @(posedge clk);
    #1;
    sweep = 1'b1;
    repeat (cycles) @(posedge clk);
    #1;
    sweep = 1'b0;
    while (sw_active) begin
      @(posedge clk);
      #1;
    end
    traffic = TR_OFF;
    idle_cycles(2);
    check_contents("random traffic");
    $display(
        "%s: random traffic, %0d cycles: %0d passes, %0d engine reads (%0d of the word under test in its window)",
        NAME, cycles, int'(sw_passes[0]) - passes_before, eng_reads - reads_before,
        hold_reads - hold_before);
  endtask

  cmb_remap_t map_none;
  cmb_remap_t map_rows;
  cmb_remap_t map_full;

  initial begin
    rst_n         = 1'b0;
    remap         = '0;
    eng_re        = 1'b0;
    eng_raddr     = '0;
    eng_we        = 1'b0;
    eng_waddr     = '0;
    eng_wdata     = '0;
    sweep         = 1'b0;
    target        = '0;
    target_go     = 1'b0;
    lo            = '0;
    hi            = AW'(DEPTH - 1);
    block         = '0;
    direct        = 1'b0;
    d_sel         = 1'b0;
    d_start       = 1'b0;
    d_addr        = '0;
    d_last        = '0;
    d_stop        = 1'b0;
    traffic       = TR_OFF;
    read_percent  = 0;
    write_percent = 0;
    hit_percent   = 0;
    write_phase   = 0;
    avoid_word    = 1'b0;
    for (int r = 0; r < int'(DEPTH); r++) faulty[r] = 1'b0;

    map_none = '0;
    map_rows = '0;
    map_rows.row0_valid = 1'b1;
    map_rows.row0 = FUSE_ROW_W'(DEPTH / 2);
    map_rows.row1_valid = 1'b1;
    map_rows.row1 = FUSE_ROW_W'(1);
    map_full = map_rows;
    map_full.col_valid = 1'b1;
    map_full.col = COL_W'(WIDTH / 2);

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // (a), (b), (h) with each remap, then (g)
    set_remap(map_none);
    random_tests(RANDOM_CYCLES, 20);
    set_remap(map_full);
    random_tests(RANDOM_CYCLES, 20);
    timing_tests();

    // (c), (d), (e) on the word engine alone
    direct = 1'b1;
    window_tests();
    abort_tests();
    stop_tests();
    direct = 1'b0;
    sweep_clear_after_w1();

    // (f) with and without a column entry
    defect_tests(map_rows);
    defect_tests(map_full);

    traffic = TR_OFF;
    idle_cycles(4);
    check_contents("end");
    $display(
        "%s: %0d engine reads, %0d tester reads, %0d tester writes, %0d words (%0d skipped, %0d failed), %0d errors",
        NAME, eng_reads, tester_reads, tester_writes, words_done, words_skipped, words_failed,
        errors);
    done = 1'b1;
  end

endmodule
