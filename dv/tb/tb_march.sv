module tb;
  import cmb_pkg::*;

`ifdef TB_CFG_DEFAULT
  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
  localparam int RANDOM_RUNS = 60;
  localparam int RANDOM_ROWS = 96;
`else
  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
  localparam int RANDOM_RUNS = 300;
  localparam int RANDOM_ROWS = 4096;
`endif
  localparam int NM = num_macros(CFG);
  localparam int MAX_FAULTS = 4;
  // ops a stop may let through after the stopping op
  localparam int OVERRUN = 12;
  localparam int CNT_MAX = 65535;

  typedef struct {
    int row;  // -1 for every row
    int bit_idx;
    bit value;
  } fault_t;

  typedef struct packed {
    cmb_fail_rec_t         rec;
    logic [MAX_PWIDTH-1:0] expected;
    logic [MAX_PWIDTH-1:0] read;
  } slot_t;

  typedef struct {
    int op;
    int macro;
  } fail_t;

  logic                               clk;
  logic                               rst_n;
  logic                               prog_we;
  logic          [               3:0] prog_idx;
  cmb_elem_t                          prog_wdata;
  cmb_elem_t     [              15:0] prog;
  logic                               start;
  cmb_run_req_t                       run;
  logic          [    MAX_PWIDTH-1:0] cmp_mask;
  logic                               abort;
  logic                               busy;
  logic                               done;
  logic                               fail;
  logic                               stopped;
  logic                               aborted;
  logic                               software;
  logic          [RUN_FAIL_CNT_W-1:0] run_fails;
  cmb_capture_t                       capture;
  cmb_op_t       [            NM-1:0] op;
  logic          [    MAX_PWIDTH-1:0] cmp_mask_out;
  logic          [            NM-1:0] clr;
  logic          [            NM-1:0] cap_load;
  logic          [            NM-1:0] march_mode;
  cmb_fail_rec_t [            NM-1:0] rec;
  cmb_cap_data_t [            NM-1:0] cap;

  cmb_march #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .prog_we_i   (prog_we),
      .prog_idx_i  (prog_idx),
      .prog_wdata_i(prog_wdata),
      .prog_o      (prog),
      .start_i     (start),
      .run_i       (run),
      .cmp_mask_i  (cmp_mask),
      .abort_i     (abort),
      .busy_o      (busy),
      .done_o      (done),
      .fail_o      (fail),
      .stopped_o   (stopped),
      .aborted_o   (aborted),
      .software_o  (software),
      .run_fails_o (run_fails),
      .capture_o   (capture),
      .op_o        (op),
      .cmp_mask_o  (cmp_mask_out),
      .clr_o       (clr),
      .cap_load_o  (cap_load),
      .march_mode_o(march_mode),
      .rec_i       (rec),
      .cap_i       (cap)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int runs = 0;
  int runs_stopped = 0;
  int runs_aborted = 0;
  int runs_captured = 0;
  int runs_multi = 0;

  // macro geometry
  function automatic int depth_of(int m);
    if (m < int'(CFG.num_hist)) return CFG.hist_depth;
    if (m < int'(CFG.num_hist + CFG.num_hash)) return CFG.hash_depth;
    return CFG.huff_depth;
  endfunction

  function automatic int width_of(int m);
    if (m < int'(CFG.num_hist)) return CFG.hist_width;
    if (m < int'(CFG.num_hist + CFG.num_hash)) return CFG.hash_width;
    return CFG.huff_width;
  endfunction

  // stand-in collars
  fault_t        faults     [NM] [MAX_FAULTS];
  int            fault_count[NM];
  slot_t         rec_pipe   [NM] [   REC_LAT];
  slot_t         post_pipe  [NM] [   CAP_LAT];
  cmb_cap_data_t cap_reg    [NM];

  function automatic logic [MAX_PWIDTH-1:0] pattern(int m, logic phys, logic pol, logic [1:0] bg,
                                                    int row);
    logic [MAX_PWIDTH-1:0] word = '0;
    int width = width_of(m) + (phys ? 1 : 0);
    for (int j = 0; j < width; j++) begin
      case (bg)
        2'd0: word[j] = pol;
        2'd1: word[j] = pol ^ row[0] ^ j[0];
        2'd2: word[j] = pol ^ row[0];
        default: word[j] = pol ^ j[0];
      endcase
    end
    return word;
  endfunction

  function automatic slot_t collar_op(int m, cmb_op_t o, logic [MAX_PWIDTH-1:0] mask);
    slot_t s = '0;
    int width = width_of(m) + (o.phys ? 1 : 0);
    int rows = depth_of(m) + (o.phys ? 2 : 0);
    logic [MAX_PWIDTH-1:0] diff;
    if (!o.valid || int'(o.addr) >= rows) return s;
    s.expected = pattern(m, o.phys, o.pol, o.bg, int'(o.addr));
    s.read = s.expected;
    for (int f = 0; f < fault_count[m]; f++) begin
      if ((faults[m][f].row < 0 || faults[m][f].row == int'(o.addr)) && faults[m][f].bit_idx < width) begin
        s.read[faults[m][f].bit_idx] = faults[m][f].value;
      end
    end
    diff = (s.expected ^ s.read) & ~mask;
    s.rec.valid = 1'b1;
    s.rec.fail = !o.write && diff != '0;
    s.rec.row = o.addr;
    s.rec.elem = o.elem;
    s.rec.opi = o.opi;
    if (s.rec.fail) begin
      for (int j = MAX_PWIDTH - 1; j >= 0; j--) begin
        if (diff[j]) s.rec.col = COL_W'(j);
      end
      s.rec.multi = $countones(diff) > 1;
    end
    if (o.write) begin
      s.read = '0;
    end
    return s;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < NM; m++) begin
        for (int k = 0; k < REC_LAT; k++) rec_pipe[m][k] <= '0;
        for (int k = 0; k < CAP_LAT; k++) post_pipe[m][k] <= '0;
      end
    end else begin
      for (int m = 0; m < NM; m++) begin
        rec_pipe[m][0] <= collar_op(m, op[m], cmp_mask_out);
        for (int k = 1; k < REC_LAT; k++) rec_pipe[m][k] <= rec_pipe[m][k-1];
        post_pipe[m][0] <= rec_pipe[m][REC_LAT-1];
        for (int k = 1; k < CAP_LAT; k++) post_pipe[m][k] <= post_pipe[m][k-1];
        if (cap_load[m]) begin
          if (!post_pipe[m][CAP_LAT-1].rec.valid || !post_pipe[m][CAP_LAT-1].rec.fail) begin
            $error("macro %0d: capture load %0d cycles after a record that did not fail", m,
                   CAP_LAT);
            errors++;
          end
          cap_reg[m] <= '{
              expected: post_pipe[m][CAP_LAT-1].expected,
              read: post_pipe[m][CAP_LAT-1].read
          };
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      rec[m] = rec_pipe[m][REC_LAT-1].rec;
      cap[m] = cap_reg[m];
    end
  end

  // program copy and March C-
  cmb_elem_t tb_prog[16];
  cmb_elem_t march_c[16];

  function automatic cmb_elem_t element(bit down, int nops, bit [3:0] write, bit [3:0] pol,
                                        bit [1:0] bg, bit last);
    cmb_elem_t e;
    e.down = down;
    e.nops_m1 = 2'(nops - 1);
    e.op_write = write;
    e.op_pol = pol;
    e.bg = cmb_bg_e'(bg);
    e.last = last;
    return e;
  endfunction

  initial begin
    for (int i = 0; i < 16; i++) march_c[i] = '0;
    march_c[0] = element(0, 1, 4'b0001, 4'b0000, 0, 0);  // up(w0)
    march_c[1] = element(0, 2, 4'b0010, 4'b0010, 0, 0);  // up(r0,w1)
    march_c[2] = element(0, 2, 4'b0010, 4'b0001, 0, 0);  // up(r1,w0)
    march_c[3] = element(1, 2, 4'b0010, 4'b0010, 0, 0);  // down(r0,w1)
    march_c[4] = element(1, 2, 4'b0010, 4'b0001, 0, 0);  // down(r1,w0)
    march_c[5] = element(0, 1, 4'b0000, 4'b0000, 0, 1);  // up(r0)
  end

  // expected op sequence of a run
  cmb_op_t exp_ops[$];
  int exp_lo;
  int exp_hi;

  function automatic void build_ops(cmb_run_req_t req);
    cmb_elem_t elems[$];
    int span = 0;
    logic use_march_c = !req.software || req.builtin;
    logic phys = req.phys;
    exp_ops.delete();
    for (int e = 0; e < 16; e++) begin
      elems.push_back(use_march_c ? march_c[e] : tb_prog[e]);
      if (elems[e].last) break;
    end
    for (int m = 0; m < NM; m++) begin
      if (req.mask[m] && depth_of(m) > span) span = depth_of(m);
    end
    if (span > 0 && phys) span += 2;
    exp_lo = int'(req.addr_lo);
    exp_hi = int'(req.addr_hi);
    if (exp_hi > span - 1) exp_hi = span - 1;
    for (int e = 0; e < elems.size(); e++) begin
      for (int i = 0; i <= exp_hi - exp_lo; i++) begin
        int row = elems[e].down ? exp_hi - i : exp_lo + i;
        for (int o = 0; o <= int'(elems[e].nops_m1); o++) begin
          cmb_op_t x = '0;
          x.valid = 1'b1;
          x.write = elems[e].op_write[o];
          x.pol = elems[e].op_pol[o];
          x.bg = elems[e].bg;
          x.phys = phys;
          x.addr = ROW_W'(row);
          x.elem = ELEM_W'(e);
          x.opi = OPI_W'(o);
          exp_ops.push_back(x);
        end
      end
    end
  endfunction

  // fails of the first n expected ops, by op then macro
  fail_t exp_fails[$];

  function automatic void build_fails(int n, logic [NM-1:0] mask, logic [MAX_PWIDTH-1:0] cmask);
    exp_fails.delete();
    for (int i = 0; i < n; i++) begin
      for (int m = 0; m < NM; m++) begin
        if (mask[m]) begin
          slot_t s = collar_op(m, exp_ops[i], cmask);
          if (s.rec.fail) exp_fails.push_back('{op: i, macro: m});
        end
      end
    end
  endfunction

  // monitor
  int cycle;
  bit run_open;
  int start_cycle;
  int done_cycle;
  int done_count;
  int load_count;
  logic [NM-1:0] run_mask;
  cmb_op_t issued[$];
  int last_issue_cycle;
  // results held before the run and at its done
  logic pre_stopped;
  logic pre_aborted;
  logic [RUN_FAIL_CNT_W-1:0] pre_run_fails;
  cmb_capture_t pre_capture;
  logic snap_fail;
  logic snap_stopped;
  logic snap_aborted;
  logic snap_software;
  logic [RUN_FAIL_CNT_W-1:0] snap_run_fails;
  cmb_capture_t snap_capture;

  task automatic report(string what);
    $error("run %0d cycle %0d: %s", runs, cycle, what);
    errors++;
  endtask

  task automatic check(bit ok, string what);
    if (!ok) report(what);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      run_open = 0;
      done_count = 0;
    end else begin
      int first;
      cmb_op_t seen;
      bit any;

      for (int i = 0; i < 16; i++) begin
        if (prog[i] != tb_prog[i]) report($sformatf("program store element %0d", i));
      end

      if (start && !busy) begin
        run_open = 1;
        start_cycle = cycle;
        run_mask = run.mask[NM-1:0];
        issued.delete();
        load_count = 0;
        pre_stopped = stopped;
        pre_aborted = aborted;
        pre_run_fails = run_fails;
        pre_capture = capture;
      end

      if (run_open && cycle > start_cycle) begin
        check(busy, "busy low during the run");
        check(march_mode == run_mask, "march mode does not follow the run mask");
      end else begin
        check(march_mode == '0, "march mode outside a run");
      end
      if (!run_open) begin
        check(!busy, "busy high outside a run");
        check(!done, "done outside a run");
      end
      check(clr == ((run_open && cycle == start_cycle + 1) ? run_mask : '0), "clear pulse");
      check($onehot0(cap_load), "capture load not one-hot");
      if (cap_load != '0) load_count++;

      // ops reach every macro of the run together
      any   = 0;
      first = -1;
      for (int m = 0; m < NM; m++) begin
        if (run_mask[m] && first < 0) first = m;
      end
      if (first >= 0 && op[first].valid) begin
        seen = op[first];
        any  = 1;
      end
      for (int m = 0; m < NM; m++) begin
        if (run_open && run_mask[m]) begin
          if (op[m].valid != any) report($sformatf("macro %0d op valid out of step", m));
          if (any && op[m] != seen) report($sformatf("macro %0d op differs", m));
        end else if (op[m].valid) begin
          report($sformatf("op to macro %0d outside the run", m));
        end
      end
      if (any && run_open) begin
        if (issued.size() > 0) check(last_issue_cycle == cycle - 1, "gap in the op stream");
        issued.push_back(seen);
        last_issue_cycle = cycle;
      end

      if (done) begin
        check(run_open, "done without a run");
        done_cycle = cycle;
        done_count++;
        snap_fail = fail;
        snap_stopped = stopped;
        snap_aborted = aborted;
        snap_software = software;
        snap_run_fails = run_fails;
        snap_capture = capture;
        run_open = 0;
      end else if (!run_open && done_count > 0) begin
        check(
            fail == snap_fail && stopped == snap_stopped && aborted == snap_aborted
              && run_fails == snap_run_fails && capture == snap_capture && software == snap_software,
            "results changed after done");
      end
      cycle++;
    end
  end

  // drivers
  task automatic write_prog(int idx, cmb_elem_t e);
    @(negedge clk);
    prog_we = 1'b1;
    prog_idx = 4'(idx);
    prog_wdata = e;
    @(negedge clk);
    tb_prog[idx] = e;
    prog_we = 1'b0;
    prog_idx = 4'($urandom);
    prog_wdata = random_elem();
  endtask

  function automatic cmb_elem_t random_elem();
    logic [31:0] bits = $urandom;
    cmb_elem_t e = bits[$bits(cmb_elem_t)-1:0];
    e.last = 1'b0;
    return e;
  endfunction

  task automatic random_prog(int len);
    for (int i = 0; i < 16; i++) begin
      cmb_elem_t e = random_elem();
      if (i == len - 1) e.last = 1'b1;
      else if (i >= len) e.last = 1'($urandom);
      write_prog(i, e);
    end
  endtask

  function automatic logic [MAX_PWIDTH-1:0] random_word();
    logic [95:0] bits = {$urandom, $urandom, $urandom};
    return bits[MAX_PWIDTH-1:0];
  endfunction

  function automatic cmb_run_req_t random_req();
    logic [127:0] bits = {$urandom, $urandom, $urandom, $urandom};
    return bits[$bits(cmb_run_req_t)-1:0];
  endfunction

  function automatic cmb_run_req_t base_req(logic [NM-1:0] mask);
    cmb_run_req_t r = '0;
    r.mask = MAX_MACROS'(mask);
    r.software = 1'b1;
    r.addr_lo = '0;
    r.addr_hi = '1;
    return r;
  endfunction

  function automatic void clear_faults();
    for (int m = 0; m < NM; m++) fault_count[m] = 0;
  endfunction

  function automatic void add_fault(int m, int row, int bit_idx, bit value);
    if (fault_count[m] < MAX_FAULTS) begin
      faults[m][fault_count[m]] = '{row: row, bit_idx: bit_idx, value: value};
      fault_count[m]++;
    end
  endfunction

  function automatic void random_faults(logic [NM-1:0] mask, int lo, int hi, bit phys);
    int shared_row = lo + int'($urandom_range(0, (hi > lo) ? hi - lo : 0));
    clear_faults();
    for (int m = 0; m < NM; m++) begin
      int width = width_of(m) + (phys ? 1 : 0);
      if (!mask[m]) continue;
      if ($urandom_range(0, 2) == 0)
        add_fault(m, shared_row, $urandom_range(0, width - 1), 1'($urandom));
      for (int f = $urandom_range(0, 2); f > 0; f--) begin
        int row = ($urandom_range(
            0, 4
        ) == 0) ? int'($urandom_range(
            0, depth_of(m) + 1
        )) : lo + int'($urandom_range(
            0, (hi > lo) ? hi - lo : 0
        ));
        add_fault(m, row, $urandom_range(0, width - 1), 1'($urandom));
      end
    end
  endfunction

  function automatic logic [NM-1:0] random_mask();
    logic [NM-1:0] mask;
    do begin
      mask = NM'({$urandom, $urandom});
      if ($urandom_range(0, 1) == 0) mask &= NM'({$urandom, $urandom});
    end while (mask == '0);
    return mask;
  endfunction

  function automatic cmb_capture_t expected_capture(fail_t f, logic [MAX_PWIDTH-1:0] cmask);
    cmb_capture_t c = '0;
    slot_t s = collar_op(f.macro, exp_ops[f.op], cmask);
    c.valid = 1'b1;
    c.macro = MACRO_IDX_W'(f.macro);
    c.elem = exp_ops[f.op].elem;
    c.opi = exp_ops[f.op].opi;
    c.addr = exp_ops[f.op].addr;
    c.expected = s.expected;
    c.read = s.read;
    return c;
  endfunction

  // abort_at and restart_at count cycles after the start, and a negative value leaves them out
  task automatic do_run(cmb_run_req_t req, logic [MAX_PWIDTH-1:0] cmask, int abort_at = -1,
                        int restart_at = -1);
    logic [MAX_PWIDTH-1:0] used_cmask = cmask;
    logic [NM-1:0] mask = req.mask[NM-1:0];
    int count_before = done_count;
    int abort_cycle = -1;
    int n_all;
    int n;
    int limit;
    bit stop_mode = req.software && req.stop_on_fail;
    bit hit;
    bit expect_aborted;
    int k = int'(req.skip);
    cmb_capture_t want;

    runs++;
    build_ops(req);
    n_all = exp_ops.size();

    @(negedge clk);
    check(!busy, "busy before start");
    start = 1'b1;
    run = req;
    cmp_mask = cmask;
    @(negedge clk);
    start = 1'b0;
    run = random_req();
    cmp_mask = random_word();

    limit = n_all + 200;
    for (int c = 1; c < limit && done_count == count_before; c++) begin
      abort = (c == abort_at);
      if (abort) abort_cycle = cycle;
      if (c == restart_at && busy) begin
        start = 1'b1;
        run.mask = MAX_MACROS'(random_mask());
      end else begin
        start = 1'b0;
      end
      @(negedge clk);
    end
    abort = 1'b0;
    start = 1'b0;
    check(done_count == count_before + 1, "run did not end");
    repeat (3) @(negedge clk);

    // op stream
    n = issued.size();
    check(n <= n_all, $sformatf("%0d ops issued, %0d expected", n, n_all));
    for (int i = 0; i < n && i < n_all; i++) begin
      if (issued[i] != exp_ops[i]) begin
        check(0, $sformatf("op %0d is %p, expected %p", i, issued[i], exp_ops[i]));
        break;
      end
    end
    check(done_cycle - start_cycle <= n + 32, $sformatf(
          "run of %0d ops took %0d cycles", n, done_cycle - start_cycle));

    // fails of every expected op decide where a stop must fall
    build_fails(n_all, mask, used_cmask);
    hit = stop_mode && exp_fails.size() > k;
    if (abort_cycle < 0) begin
      if (hit) begin
        check(n > exp_fails[k].op && n <= exp_fails[k].op + 1 + OVERRUN, $sformatf(
              "stop at op %0d issued %0d ops", exp_fails[k].op, n));
      end else begin
        check(n == n_all, $sformatf("%0d ops issued, %0d expected", n, n_all));
      end
    end else begin
      if (n > 0) check(last_issue_cycle <= abort_cycle + 2, "ops issued after the abort");
      if (!hit) check(n >= n_all || n >= abort_cycle - start_cycle - 8, "abort cut the run short");
    end

    // results over the ops that were issued
    build_fails(n, mask, used_cmask);
    hit = stop_mode && exp_fails.size() > k;
    runs_stopped += int'(hit);
    runs_aborted += int'(abort_cycle >= 0);
    runs_captured += int'(req.software && (hit || (!stop_mode && exp_fails.size() > 0)));
    for (int i = 1; i < exp_fails.size(); i++) begin
      if (exp_fails[i].op == exp_fails[i-1].op) begin
        runs_multi++;
        break;
      end
    end
    check(snap_fail == (exp_fails.size() > 0), "fail flag");
    check(snap_software == req.software, "software flag");
    check(cmp_mask_out == used_cmask, "compare mask");
    if (req.software) begin
      expect_aborted = abort_cycle > start_cycle && abort_cycle < done_cycle;
      want = '0;
      if (hit) want = expected_capture(exp_fails[k], used_cmask);
      else if (!stop_mode && exp_fails.size() > 0)
        want = expected_capture(exp_fails[0], used_cmask);
      check(snap_stopped == hit, "stopped flag");
      check(snap_aborted == expect_aborted, "aborted flag");
      check(
          snap_run_fails == RUN_FAIL_CNT_W'(hit ? ((k + 1 > CNT_MAX) ? CNT_MAX : k + 1) :
                                              (exp_fails.size() > CNT_MAX ? CNT_MAX : exp_fails.size())),
          $sformatf("run fails %0d, %0d fails seen", snap_run_fails, exp_fails.size()));
      check(snap_capture == want, $sformatf("capture %p, expected %p", snap_capture, want));
      check(load_count == int'(want.valid), $sformatf("%0d capture loads", load_count));
    end else begin
      check(
          snap_stopped == pre_stopped && snap_aborted == pre_aborted &&
            snap_run_fails == pre_run_fails && snap_capture == pre_capture,
          "automatic run changed the software results");
      check(load_count == 0, "capture load in an automatic run");
    end
  endtask

  // tests
  task automatic test_march_c();
    cmb_run_req_t req;
    logic [NM-1:0] mask = '0;
    mask[0] = 1'b1;
    mask[NM-1] = 1'b1;
    clear_faults();
    add_fault(0, 3, 1, 1'b1);
    add_fault(NM - 1, 0, 0, 1'b0);
    add_fault(NM - 1, depth_of(NM - 1) - 1, 2, 1'b1);
    req = base_req(mask);
    req.software = 1'b0;
    req.addr_lo = 12'd5;
    req.stop_on_fail = 1'b1;
    do_run(req, '1);
    req.software = 1'b1;
    req.builtin = 1'b1;
    req.stop_on_fail = 1'b0;
    req.addr_lo = '0;
    do_run(req, '0);
  endtask

  // every background, both orders, one to four ops, and a program with no last element
  task automatic test_elements();
    cmb_run_req_t req = base_req(NM'(1) | (NM'(1) << (NM - 1)));
    for (int i = 0; i < 16; i++) begin
      write_prog(i, element(i[0], (i >> 1) % 4 + 1, 4'(i * 5), 4'(i * 3), 2'(i >> 2), 0));
    end
    random_faults(req.mask[NM-1:0], 2, 9, 0);
    req.addr_lo = 12'd2;
    req.addr_hi = 12'd9;
    do_run(req, '0);
    req.phys = 1'b1;
    req.addr_hi = '1;
    req.addr_lo = 12'(depth_of(0) - 4);
    random_faults(req.mask[NM-1:0], depth_of(0) - 4, depth_of(0) + 1, 1);
    do_run(req, '0);
  endtask

  // several fails in one cycle and a stop at each of them
  task automatic test_stop();
    cmb_run_req_t req;
    logic [NM-1:0] mask = '1;
    random_prog(3);
    clear_faults();
    for (int m = 0; m < NM; m++) begin
      if (m % 2 == 0) add_fault(m, 4, 0, 1'b1);
      if (m % 3 == 0) add_fault(m, 6, 1, 1'b0);
    end
    add_fault(1, 4, 3, 1'b1);
    write_prog(0, element(0, 1, 4'b0001, 4'b0000, 0, 0));
    write_prog(1, element(0, 4, 4'b0000, 4'b0110, 1, 0));
    write_prog(2, element(1, 3, 4'b0010, 4'b0101, 0, 1));
    req = base_req(mask);
    req.addr_hi = 12'd7;
    for (int k = 0; k < 3 * NM; k += (k < NM + 2) ? 1 : 7) begin
      req.stop_on_fail = 1'b1;
      req.skip = SKIP_W'(k);
      do_run(req, '0);
    end
    req.stop_on_fail = 1'b0;
    do_run(req, '0);
    req.stop_on_fail = 1'b1;
    req.skip = '1;
    do_run(req, '0);
  endtask

  task automatic test_abort();
    cmb_run_req_t req = base_req('1);
    req.builtin = 1'b1;
    req.addr_hi = 12'd11;
    random_faults(req.mask[NM-1:0], 0, 11, 0);
    foreach (req.mask[i]) if (i >= NM) req.mask[i] = 1'($urandom);
    for (int a = 1; a < 130; a += 1 + a / 8) begin
      req.stop_on_fail = a % 3 == 0;
      req.skip = SKIP_W'(a % 5);
      do_run(req, '0, a);
    end

    // an abort while idle changes nothing
    @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic test_restart();
    cmb_run_req_t req = base_req(random_mask());
    req.builtin = 1'b1;
    req.addr_hi = 12'd7;
    random_faults(req.mask[NM-1:0], 0, 7, 0);
    for (int r = 1; r < 100; r += 7) do_run(req, '0, -1, r);
  endtask

  // no ops at all: first row above the span
  task automatic test_empty();
    cmb_run_req_t req = base_req(NM'(1) << (NM - 1));
    req.addr_lo = 12'(depth_of(NM - 1));
    req.addr_hi = '1;
    clear_faults();
    do_run(req, '0);
    req.phys = 1'b1;
    req.addr_lo = 12'(depth_of(NM - 1) + 2);
    do_run(req, '0);
  endtask

  task automatic test_saturate();
    cmb_run_req_t req = base_req('1);
    for (int i = 0; i < 16; i++) write_prog(i, element(0, 4, 4'b0000, 4'b0000, 0, 0));
    clear_faults();
    for (int m = 0; m < NM; m++) add_fault(m, -1, 0, 1'b1);
    req.addr_hi = 12'(CNT_MAX / (64 * NM) + 1);
    do_run(req, '0);
    req.stop_on_fail = 1'b1;
    req.skip = '1;
    do_run(req, '0);
    req.skip = SKIP_W'(CNT_MAX - 3);
    do_run(req, '0);
  endtask

  task automatic test_random(int count);
    for (int i = 0; i < count; i++) begin
      cmb_run_req_t req = base_req(random_mask());
      cmb_run_req_t noise = random_req();
      logic [MAX_PWIDTH-1:0] cmask = '0;
      int span = 0;
      int lo;
      int hi;
      req.mask[MAX_MACROS-1:NM] = noise.mask[MAX_MACROS-1:NM];
      req.software = $urandom_range(0, 7) != 0;
      req.builtin = $urandom_range(0, 3) == 0;
      req.phys = 1'($urandom);
      req.stop_on_fail = 1'($urandom);
      req.skip = SKIP_W'($urandom_range(0, 3) == 0 ? $urandom_range(0, 40) : $urandom_range(0, 4));
      for (int m = 0; m < NM; m++) if (req.mask[m] && depth_of(m) > span) span = depth_of(m);
      span += req.phys ? 2 : 0;
      lo = $urandom_range(0, span - 1);
      hi = lo + $urandom_range(0, RANDOM_ROWS);
      if ($urandom_range(0, 3) == 0) begin
        hi = 4095;
        if (span - 1 - lo > RANDOM_ROWS) lo = span - 1 - $urandom_range(0, RANDOM_ROWS);
      end
      if (!req.software && span > RANDOM_ROWS) req.mask = 32'(NM'(1) << (NM - 1));
      req.addr_lo = 12'(lo);
      req.addr_hi = 12'(hi);
      if ($urandom_range(0, 3) == 0) cmask = random_word() & random_word();
      if (!req.builtin && $urandom_range(0, 2) == 0) random_prog($urandom_range(1, 16));
      random_faults(req.mask[NM-1:0], lo, (hi < span) ? hi : span - 1, req.phys);
      do_run(req, cmask, $urandom_range(0, 9) == 0 ? int'($urandom_range(0, 300)) : -1,
             $urandom_range(0, 5) == 0 ? int'($urandom_range(1, 60)) : -1);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    prog_we = 1'b0;
    prog_idx = '0;
    prog_wdata = '0;
    start = 1'b0;
    run = '0;
    cmp_mask = '0;
    abort = 1'b0;
    for (int i = 0; i < 16; i++) tb_prog[i] = '0;
    clear_faults();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(!busy && !done && !fail && !stopped && !aborted && run_fails == '0 && capture == '0,
          "state after reset");

    test_march_c();
    test_elements();
    test_stop();
    test_abort();
    test_restart();
    test_empty();
`ifdef TB_CFG_DEFAULT
    test_saturate();
`endif
    test_random(RANDOM_RUNS);

    repeat (5) @(negedge clk);
    $display(
        "tb_march: %0d runs (%0d stopped, %0d aborted, %0d captured, %0d with several fails in a cycle), %0d errors",
        runs, runs_stopped, runs_aborted, runs_captured, runs_multi, errors);
    if (errors != 0) $fatal(1, "tb_march failed");
    $finish;
  end

endmodule
