module tb;

  import cmb_pkg::*;

`ifdef CMB_SMALL
  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
`else
  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
`endif
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned MAX_LATENCY = 12;

  logic clk;
  logic rst_n;
  logic fuse_req;
  logic [4:0] fuse_addr;
  logic fuse_ack;
  logic [31:0] fuse_data;
  logic fuse_err;
  cmb_remap_t [NM-1:0] remap;
  logic busy;
  logic done;
  logic [NM-1:0] fuse_err_flags;
  logic fuse_err_evt;

  // repair flow side
  localparam int unsigned MAX_ROWS = 2048;
  localparam int unsigned STEP_BOUND = 8;
  localparam int unsigned VERDICT_DELAY_MAX = 63;
  localparam int KIND_ROWS = 0;
  localparam int KIND_COLUMN = 1;
  localparam int KIND_LOGICAL = 2;

  cmb_ana_t      [         NM-1:0] ana;
  cmb_remap_t    [         NM-1:0] proposal;
  logic          [         NM-1:0] ana_we;
  logic          [         NM-1:0] ana_seeded;
  cmb_defect_t   [         NM-1:0] defect;
  logic                            defect_we;
  logic          [MACRO_IDX_W-1:0] defect_macro;
  cmb_defect_t                     defect_wdata;
  cmb_remap_t    [         NM-1:0] pend;
  cmb_fail_rec_t [         NM-1:0] rec;
  logic          [         NM-1:0] pending;
  logic          [         NM-1:0] window;
  logic          [         NM-1:0] tt_busy;
  logic                            ana_busy;
  logic                            rep_busy;
  logic                            run_req;
  cmb_run_req_t                    run;
  logic          [ MAX_PWIDTH-1:0] run_cmp_mask;
  logic                            run_ack;
  logic                            run_done;
  cmb_origin_t   [         NM-1:0] origin;
  logic                            repair_evt;
  logic          [         NM-1:0] unrep;
  logic                            restore_we;
  logic          [MACRO_IDX_W-1:0] restore_idx;
  cmb_remap_t                      restore_data;

  cmb_repair #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fuse_req_o    (fuse_req),
      .fuse_addr_o   (fuse_addr),
      .fuse_ack_i    (fuse_ack),
      .fuse_data_i   (fuse_data),
      .fuse_err_i    (fuse_err),
      .remap_o       (remap),
      .busy_o        (busy),
      .done_o        (done),
      .fuse_err_o    (fuse_err_flags),
      .fuse_err_evt_o(fuse_err_evt),
      .ana_i         (ana),
      .proposal_i    (proposal),
      .ana_we_i      (ana_we),
      .ana_seeded_i  (ana_seeded),
      .defect_i      (defect),
      .defect_we_o   (defect_we),
      .defect_macro_o(defect_macro),
      .defect_o      (defect_wdata),
      .pend_o        (pend),
      .rec_i         (rec),
      .pending_o     (pending),
      .window_i      (window),
      .tt_busy_i     (tt_busy),
      .ana_busy_i    (ana_busy),
      .rep_busy_o    (rep_busy),
      .run_req_o     (run_req),
      .run_o         (run),
      .run_cmp_mask_o(run_cmp_mask),
      .run_ack_i     (run_ack),
      .run_done_i    (run_done),
      .origin_o      (origin),
      .repair_evt_o  (repair_evt),
      .unrepairable_o(unrep),
      .restore_we_i  (restore_we),
      .restore_idx_i (restore_idx),
      .restore_i     (restore_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;

  // fuse box contents and expected results
  logic [31:0] fuse_word[NM];
  logic fuse_bad[NM];
  logic [31:0] expected_remap[NM];
  logic expected_drop[NM];
  int unsigned latency_min;
  int unsigned latency_max;

  // reference reading of the fuse word rules
  function automatic void expect_word(input int unsigned m);
    logic [31:0] w;
    logic [31:0] r;
    logic drop;
    int unsigned depth;
    int unsigned width;
    w     = fuse_word[m];
    depth = macro_depth(CFG, m);
    width = macro_width(CFG, m);
    r     = 32'h0;
    drop  = 1'b0;
    if (fuse_bad[m]) begin
      drop = 1'b1;
    end else begin
      if (w[31]) begin
        if (int'(w[30:20]) < int'(depth)) r[31:20] = w[31:20];
        else drop = 1'b1;
      end
      if (w[19]) begin
        if (int'(w[18:8]) >= int'(depth)) drop = 1'b1;
        else if (w[31] && w[18:8] == w[30:20]) drop = 1'b1;
        else r[19:8] = w[19:8];
      end
      if (w[7]) begin
        if (int'(w[6:0]) > int'(width)) drop = 1'b1;
        else r[7:0] = w[7:0];
      end
    end
    expected_remap[m] = r;
    expected_drop[m]  = drop;
  endfunction

  function automatic logic [10:0] pick_row(input int unsigned depth);
    int unsigned roll;
    roll = $urandom_range(0, 9);
    if (roll == 0 && depth < 2048) return 11'($urandom_range(depth, 2047));
    if (roll == 1 && depth < 2048) return 11'(depth);
    if (roll == 2) return 11'(depth - 1);
    if (roll == 3) return 11'h0;
    return 11'($urandom_range(0, depth - 1));
  endfunction

  function automatic logic [6:0] pick_col(input int unsigned width);
    int unsigned roll;
    roll = $urandom_range(0, 9);
    if (roll == 0) return 7'($urandom_range(width + 1, 127));
    if (roll == 1) return 7'(width + 1);
    if (roll == 2) return 7'(width);
    return 7'($urandom_range(0, width));
  endfunction

  // random word, biased toward the boundaries of each check
  function automatic logic [31:0] random_word(input int unsigned m, input int unsigned err_pct);
    logic [31:0] w;
    int unsigned depth;
    int unsigned width;
    depth       = macro_depth(CFG, m);
    width       = macro_width(CFG, m);
    w           = $urandom();
    w[31]       = ($urandom_range(0, 2) != 0);
    w[30:20]    = pick_row(depth);
    w[19]       = ($urandom_range(0, 2) != 0);
    w[18:8]     = ($urandom_range(0, 4) == 0) ? w[30:20] : pick_row(depth);
    w[7]        = ($urandom_range(0, 2) != 0);
    w[6:0]      = pick_col(width);
    fuse_bad[m] = ($urandom_range(0, 99) < err_pct);
    return w;
  endfunction

  // fuse box with variable latency
  function automatic logic [31:0] box_word(input logic [4:0] addr);
    for (int unsigned m = 0; m < NM; m++) if (32'(addr) == m) return fuse_word[m];
    return 32'hdead_beef;
  endfunction

  function automatic logic box_bad(input logic [4:0] addr);
    for (int unsigned m = 0; m < NM; m++) if (32'(addr) == m) return fuse_bad[m];
    return 1'b1;
  endfunction

  int unsigned box_wait;
  logic box_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      box_pending <= 1'b0;
      box_wait    <= 0;
      fuse_ack    <= 1'b0;
      fuse_err    <= 1'b0;
      fuse_data   <= $urandom();
    end else begin
      fuse_ack  <= 1'b0;
      fuse_err  <= 1'($urandom());
      fuse_data <= $urandom();
      if (fuse_ack) begin
        box_pending <= 1'b0;
      end else if (fuse_req && !box_pending) begin
        int unsigned latency;
        latency = $urandom_range(latency_min, latency_max);
        box_pending <= 1'b1;
        box_wait    <= latency - 1;
        if (latency == 1) begin
          fuse_ack  <= 1'b1;
          fuse_data <= box_word(fuse_addr);
          fuse_err  <= box_bad(fuse_addr);
        end
      end else if (box_pending && box_wait != 0) begin
        box_wait <= box_wait - 1;
        if (box_wait == 1) begin
          fuse_ack  <= 1'b1;
          fuse_data <= box_word(fuse_addr);
          fuse_err  <= box_bad(fuse_addr);
        end
      end
    end
  end

  // protocol and event monitor
  int unsigned next_addr;
  int unsigned evt_count;
  int unsigned evt_index;
  int unsigned cycles;
  logic req_prev;
  logic ack_prev;
  logic [4:0] addr_prev;
  logic [NM-1:0] err_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr <= 0;
      evt_count <= 0;
      evt_index <= 0;
      cycles    <= 0;
      req_prev  <= 1'b0;
      ack_prev  <= 1'b0;
      addr_prev <= '0;
      err_prev  <= '0;
    end else begin
      cycles    <= cycles + 1;
      req_prev  <= fuse_req;
      ack_prev  <= fuse_ack;
      addr_prev <= fuse_addr;
      err_prev  <= fuse_err_flags;

      if (busy == done) begin
        $error("busy %0b and done %0b disagree", busy, done);
        errors++;
      end
      if (fuse_req && done) begin
        $error("fuse request after the load is done");
        errors++;
      end
      if (fuse_ack && !fuse_req) begin
        $error("box acknowledged without a request");
        errors++;
      end
      if (req_prev && !ack_prev && !fuse_req) begin
        $error("request withdrawn before its acknowledge");
        errors++;
      end
      if (req_prev && !ack_prev && fuse_req && fuse_addr != addr_prev) begin
        $error("fuse address changed while requested");
        errors++;
      end
      if (fuse_req && !req_prev && 32'(fuse_addr) != next_addr) begin
        $error("request for macro %0d, expected %0d", fuse_addr, next_addr);
        errors++;
      end
      if (fuse_req && fuse_ack) next_addr <= next_addr + 1;

      if ((err_prev & ~fuse_err_flags) != '0) begin
        $error("fuse error flag cleared without reset");
        errors++;
      end

      // one event per dropped word, in macro order, with its flag
      if (fuse_err_evt) begin
        int unsigned k;
        k = evt_index;
        while (k < NM && !expected_drop[k]) k++;
        if (k >= NM) begin
          $error("unexpected fuse error event");
          errors++;
        end else if (!fuse_err_flags[k]) begin
          $error("event for macro %0d without its flag", k);
          errors++;
        end
        evt_index <= k + 1;
        evt_count <= evt_count + 1;
      end
    end
  end

  task automatic apply_reset();
    rst_n = 1'b0;
    reset_flow_bench();
    for (int unsigned m = 0; m < NM; m++) expect_word(m);
    repeat (3) @(posedge clk);
    if (fuse_req || done || remap != '0 || fuse_err_flags != '0 || fuse_err_evt) begin
      $error("outputs not at reset values during reset");
      errors++;
    end
    if (pending != '0 || rep_busy || run_req || defect_we || repair_evt || unrep != '0 ||
        origin != '0 || pend != '0) begin
      $error("repair flow outputs not at reset values during reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_load(input string name);
    int unsigned bound;
    int unsigned drops;
    bound = 0;
    while (!done) begin
      @(posedge clk);
      bound++;
      if (bound > NM * (latency_max + 4) + 8) begin
        $error("%s: fuse load did not finish", name);
        errors++;
        return;
      end
    end
    repeat (2) @(posedge clk);
    drops = 0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (32'(remap[m]) != expected_remap[m]) begin
        $error("%s: macro %0d remap %08h, expected %08h (word %08h, err %0b)", name, m, remap[m],
               expected_remap[m], fuse_word[m], fuse_bad[m]);
        errors++;
      end
      if (fuse_err_flags[m] != expected_drop[m]) begin
        $error("%s: macro %0d fuse error %0b, expected %0b", name, m, fuse_err_flags[m],
               expected_drop[m]);
        errors++;
      end
      if (expected_drop[m]) drops++;
    end
    if (evt_count != drops) begin
      $error("%s: %0d fuse error events, expected %0d", name, evt_count, drops);
      errors++;
    end
    if (next_addr != NM) begin
      $error("%s: %0d words read, expected %0d", name, next_addr, NM);
      errors++;
    end
    $display("%s: %0d macros, %0d dropped, %0d cycles", name, NM, drops, cycles);
  endtask

  // directed word for the boundary list below
  function automatic logic [31:0] make_word(input logic v0, input int unsigned r0, input logic v1,
                                            input int unsigned r1, input logic vc,
                                            input int unsigned c);
    return {v0, 11'(r0), v1, 11'(r1), vc, 7'(c)};
  endfunction

  // analyzer's defect store, written by the flow and by the bench
  logic        preset_we;
  int unsigned preset_idx;
  cmb_defect_t preset_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defect <= '0;
    end else begin
      for (int unsigned m = 0; m < NM; m++) begin
        if (defect_we && 32'(defect_macro) == m) defect[m] <= defect_wdata;
        if (preset_we && preset_idx == m) defect[m] <= preset_data;
      end
    end
  end

  // reference state of the repair flow, from the specification
  cmb_remap_t          m_remap      [NM];
  logic        [  2:0] m_field      [NM];
  logic                m_unrep      [NM];
  logic                m_pend_v     [NM];
  logic                m_recheck    [NM];
  cmb_remap_t          m_pend       [NM];
  logic        [  2:0] m_tested     [NM];
  logic        [127:0] m_row_known  [NM][2];
  logic [MAX_ROWS-1:0] m_col_known  [NM];
  int unsigned         m_repairs;
  int unsigned         m_unrep_total;
  int unsigned         m_defect_writes;

  // spare faults seen by the physical runs
  logic        [127:0] f_row_bad    [NM][2];
  logic        [127:0] f_row_reveal [NM][2];
  logic [MAX_ROWS-1:0] f_col_bad    [NM];

  typedef struct packed {
    cmb_verdict_e verdict;
    cmb_remap_t   proposal;
  } verdict_t;

  verdict_t    script_q[$];
  bit          random_verdicts;
  int          flow_macro;
  bit          defect_write_due;
  bit          spare_changed;
  int unsigned prev_end;
  bit          have_prev;
  int unsigned now;
  int unsigned seen_repairs;
  int unsigned seen_unrep;
  int unsigned seen_ana_unrep;
  int unsigned seen_defect_writes;
  logic        busy_prev;
  int unsigned total_flows = 0;
  int unsigned total_repairs = 0;
  int unsigned total_unrep = 0;
  int unsigned total_spare_tests = 0;
  int unsigned total_reanalyses = 0;
  int unsigned total_rechecks = 0;
  int unsigned total_foreign = 0;
  // analyzer writes during the runs of a repair: 0 none, 1 random, 2 unrepairable ones of the
  // macro under repair
  int          foreign_writes;
  int unsigned flow_runs;
  int unsigned max_flow_runs = 0;

  initial now = 0;
  always @(posedge clk) now <= now + 1;

  // entries of a that b does not hold, as {col, row1, row0}
  function automatic logic [2:0] differs(input cmb_remap_t a, input cmb_remap_t b);
    logic [2:0] d;
    d[0] = a.row0_valid ? !(b.row0_valid && b.row0 == a.row0) : b.row0_valid;
    d[1] = a.row1_valid ? !(b.row1_valid && b.row1 == a.row1) : b.row1_valid;
    d[2] = a.col_valid ? !(b.col_valid && b.col == a.col) : b.col_valid;
    return d;
  endfunction

  function automatic logic [2:0] used_of(input cmb_remap_t p, input cmb_remap_t s);
    logic [2:0] d;
    d = differs(p, s);
    return {p.col_valid & d[2], p.row1_valid & d[1], p.row0_valid & d[0]};
  endfunction

  function automatic cmb_remap_t clean(input cmb_remap_t s);
    cmb_remap_t c;
    c = '0;
    c.row0_valid = s.row0_valid;
    c.row1_valid = s.row1_valid;
    c.col_valid  = s.col_valid;
    if (s.row0_valid) c.row0 = s.row0;
    if (s.row1_valid) c.row1 = s.row1;
    if (s.col_valid) c.col = s.col;
    return c;
  endfunction

  function automatic cmb_remap_t lines_of(input int unsigned m);
    cmb_remap_t l;
    logic [2:0] u;
    l = '0;
    if (!m_pend_v[m]) return l;
    u = used_of(m_pend[m], m_remap[m]);
    if (u[0]) begin
      l.row0_valid = 1'b1;
      l.row0 = m_pend[m].row0;
    end
    if (u[1]) begin
      l.row1_valid = 1'b1;
      l.row1 = m_pend[m].row1;
    end
    if (u[2]) begin
      l.col_valid = 1'b1;
      l.col = m_pend[m].col;
    end
    return l;
  endfunction

  function automatic cmb_remap_t state(input logic v0, input int unsigned r0, input logic v1,
                                       input int unsigned r1, input logic vc,
                                       input int unsigned c);
    return clean({v0, 11'(r0), v1, 11'(r1), vc, 7'(c)});
  endfunction

  function automatic cmb_remap_t random_state(input int unsigned m);
    cmb_remap_t s;
    int unsigned depth;
    int unsigned width;
    depth = macro_depth(CFG, m);
    width = macro_width(CFG, m);
    s = '0;
    if ($urandom_range(0, 1) == 1) begin
      s.row0_valid = 1'b1;
      s.row0 = 11'($urandom_range(0, depth - 1));
    end
    if ($urandom_range(0, 1) == 1) begin
      s.row1_valid = 1'b1;
      s.row1 = 11'($urandom_range(0, depth - 1));
      if (s.row0_valid && s.row1 == s.row0) begin
        s.row1_valid = 1'b0;
        s.row1 = '0;
      end
    end
    if ($urandom_range(0, 1) == 1) begin
      s.col_valid = 1'b1;
      s.col = 7'($urandom_range(0, width));
    end
    return s;
  endfunction

  // a record matches the known bad cells when it tells what the record format can tell
  function automatic bit defect_matches(input cmb_defect_t d, input int unsigned m);
    int count;
    int slots;
    for (int k = 0; k < 2; k++) begin
      count = $countones(m_row_known[m][k]);
      if (d.row_bad[k] != (count > 0)) return 0;
      if (d.row_many[k] != (count > 1)) return 0;
      if (count == 1 && !m_row_known[m][k][d.row_col[k]]) return 0;
    end
    count = $countones(m_col_known[m]);
    if (d.col_many != (count > 2)) return 0;
    if (count <= 2) begin
      slots = int'(d.col_bad[0]) + int'(d.col_bad[1]);
      if (slots != count) return 0;
      for (int s = 0; s < 2; s++) begin
        if (d.col_bad[s] && !m_col_known[m][d.col_row[s]]) return 0;
      end
      if (count == 2 && d.col_row[0] == d.col_row[1]) return 0;
    end
    return 1;
  endfunction

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic fail(input string text);
    $error("%s", text);
    errors++;
  endtask

  // unseeded unrepairable words of macros not under repair, due as results a cycle later
  logic [NM-1:0] ana_result_q;

  always @(posedge clk) begin
    for (int m = 0; m < int'(NM); m++) begin
      ana_result_q[m] <= rst_n && ana_we[m] && !ana_seeded[m] &&
          ana[m].verdict == VERDICT_UNREPAIRABLE && m != flow_macro;
    end
  end

  // event monitor
  always @(negedge clk) begin
    if (!rst_n) begin
      busy_prev = 1'b0;
    end else begin
      if (repair_evt) seen_repairs++;
      for (int m = 0; m < int'(NM); m++) begin
        if (m == flow_macro) begin
          if (unrep[m]) seen_unrep++;
        end else if (unrep[m] && !ana_result_q[m]) begin
          fail($sformatf("unrepairable pulse for macro %0d with no result", m));
        end else if (!unrep[m] && ana_result_q[m]) begin
          fail($sformatf("unrepairable verdict of macro %0d gave no pulse", m));
        end else if (unrep[m]) begin
          seen_ana_unrep++;
        end
      end
      if (defect_we) begin
        seen_defect_writes++;
        if (!defect_write_due) begin
          fail($sformatf("unexpected defect write for macro %0d", defect_macro));
        end else if (int'(defect_macro) != flow_macro) begin
          fail($sformatf("defect write for macro %0d during the repair of %0d", defect_macro,
                         flow_macro));
        end else if (!defect_matches(defect_wdata, flow_macro)) begin
          fail($sformatf("macro %0d: defect record %h does not match the bad cells found",
                         flow_macro, defect_wdata));
        end
        defect_write_due = 1'b0;
      end
      if (run_req && !rep_busy) fail("run requested while the repair manager is idle");
      if (flow_macro >= 0 && rep_busy && busy_prev && pend[flow_macro] != '0) begin
        fail($sformatf("pend_o of macro %0d not zero during its repair", flow_macro));
      end
      busy_prev = rep_busy;
    end
  end

  task automatic reset_flow_bench();
    ana_we       = '0;
    ana_seeded   = '0;
    ana          = '0;
    proposal     = '0;
    rec          = '0;
    window       = '0;
    tt_busy      = '0;
    ana_busy     = 1'b0;
    run_ack      = 1'b0;
    run_done     = 1'b0;
    restore_we   = 1'b0;
    restore_idx  = '0;
    restore_data = '0;
    preset_we    = 1'b0;
    preset_idx   = 0;
    preset_data  = '0;
    script_q.delete();
    random_verdicts    = 0;
    foreign_writes     = 0;
    flow_runs          = 0;
    flow_macro         = -1;
    defect_write_due   = 0;
    have_prev          = 0;
    seen_repairs       = 0;
    seen_unrep         = 0;
    seen_ana_unrep     = 0;
    seen_defect_writes = 0;
    m_repairs          = 0;
    m_unrep_total      = 0;
    m_defect_writes    = 0;
    for (int unsigned m = 0; m < NM; m++) begin
      m_remap[m]        = '0;
      m_field[m]        = '0;
      m_unrep[m]        = 1'b0;
      m_pend_v[m]       = 1'b0;
      m_recheck[m]      = 1'b0;
      m_pend[m]         = '0;
      m_tested[m]       = '0;
      m_col_known[m]    = '0;
      f_col_bad[m]      = '0;
      for (int k = 0; k < 2; k++) begin
        m_row_known[m][k]  = '0;
        f_row_bad[m][k]    = '0;
        f_row_reveal[m][k] = '0;
      end
    end
  endtask

  // records of a spare test, and the bad cells they add to the reference record
  task automatic spare_records(input int unsigned m, input int kind, ref cmb_fail_rec_t recs[$]);
    int unsigned depth;
    int unsigned width;
    int old_count;
    int new_count;
    logic [127:0] found;
    cmb_fail_rec_t r;
    depth = macro_depth(CFG, m);
    width = macro_width(CFG, m);
    recs.delete();
    for (int k = 0; k < 2; k++) begin
      found = (kind == KIND_ROWS) ? f_row_bad[m][k] : (f_row_bad[m][k] & (128'(1) << width));
      if (found != '0) begin
        r       = '0;
        r.valid = 1'b1;
        r.fail  = 1'b1;
        r.multi = $countones(found) > 1;
        r.row   = ROW_W'(depth + k);
        for (int c = 127; c >= 0; c--) if (found[c]) r.col = COL_W'(c);
        repeat ($urandom_range(1, 3)) begin
          r.elem = ELEM_W'($urandom_range(1, 5));
          r.opi  = OPI_W'($urandom_range(0, 1));
          recs.push_back(r);
        end
      end
      old_count = $countones(m_row_known[m][k]);
      new_count = $countones(m_row_known[m][k] | found);
      if ((old_count == 0 && new_count > 0) || (old_count == 1 && new_count > 1)) begin
        spare_changed = 1;
      end
      m_row_known[m][k] = m_row_known[m][k] | found;
    end
    if (kind == KIND_COLUMN) begin
      for (int unsigned row = 0; row < depth; row++) begin
        if (f_col_bad[m][row]) begin
          r       = '0;
          r.valid = 1'b1;
          r.fail  = 1'b1;
          r.row   = ROW_W'(row);
          r.col   = COL_W'(width);
          recs.push_back(r);
        end
      end
      old_count = $countones(m_col_known[m]);
      new_count = $countones(m_col_known[m] | f_col_bad[m]);
      if (new_count != old_count && old_count <= 2) spare_changed = 1;
      m_col_known[m] = m_col_known[m] | f_col_bad[m];
    end
    if (kind == KIND_ROWS) begin
      for (int k = 0; k < 2; k++) begin
        f_row_bad[m][k]    = f_row_bad[m][k] | f_row_reveal[m][k];
        f_row_reveal[m][k] = '0;
      end
    end
    // March order is not needed: the record is the same in any order
    recs.shuffle();
  endtask

  // fail records of other macros, which the flow must not take
  task automatic noise(input int unsigned m);
    rec = '0;
    for (int unsigned o = 0; o < NM; o++) begin
      if (o != m && $urandom_range(0, 3) == 0) begin
        rec[o].valid = 1'b1;
        rec[o].fail  = 1'b1;
        rec[o].multi = 1'($urandom());
        rec[o].row   = ROW_W'(macro_depth(CFG, o) + $urandom_range(0, 1));
        rec[o].col   = COL_W'($urandom_range(0, macro_width(CFG, o)));
      end
    end
  endtask

  // stub scheduler, March engine and analyzer for one step of the flow
  task automatic serve_run(input int unsigned m, input int kind, input verdict_t answer,
                           output bit ok);
    int unsigned waited;
    int unsigned depth;
    int unsigned width;
    int unsigned length;
    int unsigned slot;
    cmb_run_req_t seen;
    cmb_run_req_t want;
    logic [MAX_PWIDTH-1:0] seen_mask;
    logic [MAX_PWIDTH-1:0] want_mask;
    cmb_fail_rec_t recs[$];
    cmb_fail_rec_t slots[$];
    cmb_fail_rec_t late;
    string name;
    ok     = 1;
    depth  = macro_depth(CFG, m);
    width  = macro_width(CFG, m);
    name   = (kind == KIND_ROWS) ? "spare-row test" :
        (kind == KIND_COLUMN) ? "spare-column test" : "analyzed run";
    waited = 0;
    while (!run_req) begin
      if (!rep_busy) begin
        fail($sformatf("macro %0d: repair ended while a %s was due", m, name));
        ok = 0;
        return;
      end
      tick();
      waited++;
      if (waited > 200) begin
        fail($sformatf("macro %0d: %s never requested", m, name));
        ok = 0;
        return;
      end
    end
    if (have_prev && now - prev_end > STEP_BOUND) begin
      fail($sformatf("macro %0d: %s requested %0d cycles after the previous step", m, name,
                     now - prev_end));
    end

    // request against the step
    seen         = run;
    seen_mask    = run_cmp_mask;
    want         = '0;
    want.mask    = MAX_MACROS'(1) << m;
    want.builtin = 1'b1;
    want_mask    = '0;
    if (kind == KIND_ROWS) begin
      want.phys    = 1'b1;
      want.addr_lo = ROW_W'(depth);
      want.addr_hi = ROW_W'(depth + 1);
    end else if (kind == KIND_COLUMN) begin
      want.phys    = 1'b1;
      want.addr_hi = ROW_W'(depth + 1);
      want_mask    = '1;
      want_mask[width] = 1'b0;
    end else begin
      want.addr_hi = ROW_W'(depth - 1);
    end
    if (seen != want || seen_mask != want_mask) begin
      fail($sformatf(
           "macro %0d: %s expected, request has mask %h phys %0b rows %0d..%0d compare mask %h",
           m, name, seen.mask, seen.phys, seen.addr_lo, seen.addr_hi, seen_mask));
      ok = 0;
      return;
    end

    // the acknowledge comes late, the request must hold
    repeat ($urandom_range(0, 3)) begin
      tick();
      if (!run_req || run != seen || run_cmp_mask != seen_mask) begin
        fail($sformatf("macro %0d: request changed before its acknowledge", m));
      end
    end
    run_ack = 1'b1;
    tick();
    run_ack = 1'b0;
    flow_runs++;
    if (run_req) fail($sformatf("macro %0d: request still up after its acknowledge", m));

    // the run, with the records of a physical run spread over it
    if (kind != KIND_LOGICAL) begin
      spare_records(m, kind, recs);
      total_spare_tests++;
    end
    length = recs.size() + $urandom_range(3, 14);
    slots.delete();
    for (int unsigned c = 0; c < length; c++) slots.push_back('0);
    late = '0;
    if (recs.size() != 0 && $urandom_range(0, 4) == 0) late = recs.pop_back();
    foreach (recs[i]) begin
      do slot = $urandom_range(0, length - 1); while (slots[slot].valid);
      slots[slot] = recs[i];
    end
    for (int unsigned c = 0; c < length; c++) begin
      noise(m);
      ana_we     = '0;
      ana_seeded = '0;
      if (foreign_writes != 0 && $urandom_range(0, 7 - 3 * foreign_writes) == 0) begin
        foreign_write(m);
      end
      if (slots[c].valid) begin
        rec[m] = slots[c];
      end else if (kind != KIND_LOGICAL) begin
        rec[m].valid = 1'($urandom());
      end else if ($urandom_range(0, 3) == 0) begin
        // logical fails are the analyzer's, never spare defects
        rec[m].valid = 1'b1;
        rec[m].fail  = 1'b1;
        rec[m].row   = ROW_W'(depth + $urandom_range(0, 1));
        rec[m].col   = COL_W'($urandom_range(0, width));
      end
      tick();
    end
    noise(m);
    ana_we     = '0;
    ana_seeded = '0;
    rec[m]     = late;
    run_done   = 1'b1;
    prev_end = now;
    tick();
    run_done = 1'b0;
    rec      = '0;
    have_prev = 1;

    // the analyzer's verdict
    if (kind == KIND_LOGICAL) begin
      repeat ($urandom_range(0, VERDICT_DELAY_MAX)) tick();
      ana_we[m]              = 1'b1;
      ana[m].verdict         = answer.verdict;
      ana[m].overflow        = (answer.verdict == VERDICT_UNREPAIRABLE) && 1'($urandom());
      ana[m].new_spares      = 2'($urandom());
      proposal[m]            = answer.proposal;
      prev_end               = now;
      tick();
      ana_we                 = '0;
    end
  endtask

  // the verdict rules for a macro that is not under repair
  task automatic model_verdict(input int unsigned m, input cmb_verdict_e verdict,
                               input cmb_remap_t p, input bit seeded);
    if (verdict == VERDICT_REPAIR) begin
      m_pend_v[m]  = 1'b1;
      m_pend[m]    = clean(p);
      m_recheck[m] = 1'b0;
    end else if (verdict == VERDICT_UNREPAIRABLE) begin
      if (seeded) begin
        m_recheck[m] = m_pend_v[m];
      end else begin
        m_pend_v[m]  = 1'b0;
        m_recheck[m] = 1'b0;
        m_unrep[m]   = 1'b1;
      end
    end
  endtask

  // an analyzer write in the middle of a run: ignored for the macro under repair
  task automatic foreign_write(input int unsigned m);
    int unsigned o;
    int unsigned roll;
    cmb_verdict_e verdict;
    cmb_remap_t p;
    bit seeded;
    o      = ($urandom_range(0, 1) == 0) ? m : $urandom_range(0, NM - 1);
    roll   = $urandom_range(0, 2);
    verdict = (roll == 0) ? VERDICT_CLEAN : (roll == 1) ? VERDICT_REPAIR : VERDICT_UNREPAIRABLE;
    p      = (verdict == VERDICT_REPAIR) ? random_state(o) : m_remap[o];
    seeded = 1'($urandom());
    if (foreign_writes == 2) begin
      o       = m;
      verdict = VERDICT_UNREPAIRABLE;
      seeded  = 0;
    end
    ana_we[o]         = 1'b1;
    ana_seeded[o]     = seeded;
    ana[o].verdict    = verdict;
    ana[o].overflow   = 1'b0;
    ana[o].new_spares = 2'($urandom());
    proposal[o]       = p;
    if (o == m) total_foreign++;
    else model_verdict(o, verdict, p, seeded);
  endtask

  function automatic verdict_t next_answer(input int unsigned m);
    verdict_t answer;
    int unsigned roll;
    if (script_q.size() != 0) return script_q.pop_front();
    answer.verdict  = VERDICT_CLEAN;
    answer.proposal = m_remap[m];
    if (random_verdicts) begin
      roll = $urandom_range(0, 99);
      if (roll >= 85) begin
        answer.verdict = VERDICT_UNREPAIRABLE;
      end else if (roll >= 40) begin
        answer.verdict  = VERDICT_REPAIR;
        answer.proposal = random_state(m);
      end
    end
    return answer;
  endfunction

  task automatic check_macro(input int unsigned m, input string tag);
    cmb_remap_t lines;
    lines = lines_of(m);
    if (remap[m] != m_remap[m]) begin
      fail($sformatf("%s: macro %0d repair state %h, expected %h", tag, m, remap[m], m_remap[m]));
    end
    if ({origin[m].col_field, origin[m].row1_field, origin[m].row0_field} != m_field[m]) begin
      fail($sformatf("%s: macro %0d field origins %03b, expected %03b", tag, m,
                     {origin[m].col_field, origin[m].row1_field, origin[m].row0_field},
                     m_field[m]));
    end
    if (origin[m].pending != m_pend_v[m] || pending[m] != m_pend_v[m]) begin
      fail($sformatf("%s: macro %0d pending %0b (origin %0b), expected %0b", tag, m, pending[m],
                     origin[m].pending, m_pend_v[m]));
    end
    if (origin[m].unrepairable != m_unrep[m]) begin
      fail($sformatf("%s: macro %0d unrepairable %0b, expected %0b", tag, m,
                     origin[m].unrepairable, m_unrep[m]));
    end
    if (pend[m] != lines) begin
      fail($sformatf("%s: macro %0d pend_o %h, expected %h", tag, m, pend[m], lines));
    end
    if (u_dut.recheck_q[m] != m_recheck[m]) begin
      fail($sformatf("%s: macro %0d re-analysis mark %0b, expected %0b", tag, m,
                     u_dut.recheck_q[m], m_recheck[m]));
    end
    if (!defect_matches(defect[m], m)) begin
      fail($sformatf("%s: macro %0d defect record %h does not match the bad cells found", tag, m,
                     defect[m]));
    end
  endtask

  task automatic check_all(input string tag);
    for (int unsigned m = 0; m < NM; m++) check_macro(m, tag);
    if (seen_repairs != m_repairs) begin
      fail($sformatf("%s: %0d repair events, expected %0d", tag, seen_repairs, m_repairs));
    end
    if (seen_unrep != m_unrep_total) begin
      fail($sformatf("%s: %0d unrepairable pulses, expected %0d", tag, seen_unrep,
                     m_unrep_total));
    end
    if (seen_defect_writes != m_defect_writes) begin
      fail($sformatf("%s: %0d defect writes, expected %0d", tag, seen_defect_writes,
                     m_defect_writes));
    end
  endtask

  task automatic expect_end(input int unsigned m, output bit ok);
    int unsigned waited;
    ok     = 0;
    waited = 0;
    while (rep_busy) begin
      if (run_req) begin
        fail($sformatf("macro %0d: run requested after the last step", m));
        return;
      end
      tick();
      if (++waited > STEP_BOUND) begin
        fail($sformatf("macro %0d: repair did not end", m));
        return;
      end
    end
    ok = 1;
    repeat (2) tick();
    check_macro(m, "repair end");
  endtask

  // a result that follows a verdict comes in the cycle after its word, as an analyzer result does
  task automatic expect_unrep(input int unsigned m, input bit at_verdict, output bit ok);
    int unsigned waited;
    ok     = 0;
    waited = 0;
    while (!unrep[m]) begin
      tick();
      if (++waited > STEP_BOUND) begin
        fail($sformatf("macro %0d: not declared unrepairable", m));
        return;
      end
    end
    if (at_verdict && waited != 0) begin
      fail($sformatf("macro %0d: unrepairable pulse %0d cycles after the verdict, expected 1", m,
                     waited + 1));
    end
    if (pending[m] || !origin[m].unrepairable) begin
      fail($sformatf("macro %0d: unrepairable pulse with pending %0b, origin %0b", m, pending[m],
                     origin[m].unrepairable));
    end
    m_unrep[m]   = 1'b1;
    m_pend_v[m]  = 1'b0;
    m_recheck[m] = 1'b0;
    m_unrep_total++;
    total_unrep++;
    expect_end(m, ok);
  endtask

  task automatic expect_apply(input int unsigned m, output bit ok);
    int unsigned waited;
    ok     = 1;
    waited = 0;
    while (!repair_evt) begin
      if (run_req) begin
        fail($sformatf("macro %0d: run requested where the repair was due", m));
        ok = 0;
        return;
      end
      tick();
      if (++waited > STEP_BOUND) begin
        fail($sformatf("macro %0d: repair never applied", m));
        ok = 0;
        return;
      end
    end
    m_field[m]  = m_field[m] | differs(m_pend[m], m_remap[m]);
    m_remap[m]  = m_pend[m];
    m_pend_v[m] = 1'b0;
    m_repairs++;
    total_repairs++;
    if (remap[m] != m_remap[m] || pending[m]) begin
      fail($sformatf("macro %0d: applied state %h pending %0b, expected %h", m, remap[m],
                     pending[m], m_remap[m]));
    end
  endtask

  // the flow of one macro as the specification gives it
  task automatic model_flow(input int unsigned m, output bit ok);
    int unsigned reanalyses;
    bit second;
    bit recheck;
    bit need_rows;
    bit need_col;
    logic [2:0] used;
    verdict_t answer;
    reanalyses = 0;
    second     = 0;
    have_prev  = 0;
    flow_runs  = 0;
    ok         = 0;
    recheck    = m_recheck[m];
    if (recheck) total_rechecks++;
    forever begin
      spare_changed = 0;

      // spare test, skipped by a repair marked for re-analysis
      if (!recheck) begin
        used      = used_of(m_pend[m], m_remap[m]);
        need_rows = (used[0] && !m_tested[m][0]) || (used[1] && !m_tested[m][1]);
        need_col  = used[2] && !m_tested[m][2];
        if (need_rows) begin
          serve_run(m, KIND_ROWS, '0, ok);
          if (!ok) return;
          m_tested[m][1:0] = 2'b11;
        end
        if (need_col) begin
          serve_run(m, KIND_COLUMN, '0, ok);
          if (!ok) return;
          m_tested[m][2] = 1'b1;
        end
      end

      // apply and retest
      if (!recheck && !spare_changed) begin
        expect_apply(m, ok);
        if (!ok) return;
        answer = next_answer(m);
        serve_run(m, KIND_LOGICAL, answer, ok);
        if (!ok) return;
        if (answer.verdict == VERDICT_CLEAN) begin
          m_unrep[m] = 1'b0;
          expect_end(m, ok);
          return;
        end
        if (answer.verdict == VERDICT_REPAIR && !second) begin
          second      = 1;
          m_pend[m]   = clean(answer.proposal);
          m_pend_v[m] = 1'b1;
          continue;
        end
        expect_unrep(m, 1'b1, ok);
        return;
      end

      // re-analysis
      if (!recheck) begin
        m_defect_writes++;
        defect_write_due = 1;
        if (reanalyses == 2) begin
          expect_unrep(m, 1'b0, ok);
          return;
        end
      end
      recheck = 0;
      reanalyses++;
      total_reanalyses++;
      answer = next_answer(m);
      serve_run(m, KIND_LOGICAL, answer, ok);
      if (!ok) return;
      m_recheck[m] = 1'b0;
      if (answer.verdict == VERDICT_REPAIR) begin
        m_pend[m] = clean(answer.proposal);
        continue;
      end
      if (answer.verdict == VERDICT_CLEAN) begin
        m_pend_v[m] = 1'b0;
        expect_end(m, ok);
        return;
      end
      expect_unrep(m, 1'b1, ok);
      return;
    end
  endtask

  // carries out every pending repair of the window, lowest macro first
  task automatic run_repairs(input string tag);
    int cand;
    int unsigned waited;
    bit ok;
    for (int guard = 0; guard < 64; guard++) begin
      cand = -1;
      for (int m = int'(NM) - 1; m >= 0; m--) begin
        if (m_pend_v[m] && window[m] && !tt_busy[m]) cand = m;
      end
      if (cand < 0) begin
        repeat (12) begin
          tick();
          if (rep_busy || run_req) begin
            fail($sformatf("%s: repair started with nothing pending in the window", tag));
            return;
          end
        end
        return;
      end
      flow_macro = cand;
      waited = 0;
      while (!rep_busy) begin
        tick();
        if (++waited > STEP_BOUND) begin
          fail($sformatf("%s: repair of macro %0d did not start", tag, cand));
          flow_macro = -1;
          return;
        end
      end
      total_flows++;
      model_flow(cand, ok);
      if (flow_runs > 6) fail($sformatf("%s: repair of macro %0d took %0d runs", tag, cand,
                                        flow_runs));
      if (flow_runs > max_flow_runs) max_flow_runs = flow_runs;
      waited = 0;
      while (!ok && rep_busy) begin
        tick();
        if (++waited > 2000) begin
          fail($sformatf("%s: repair of macro %0d hangs", tag, cand));
          flow_macro = -1;
          return;
        end
      end
      flow_macro = -1;
    end
    fail($sformatf("%s: repairs never ended", tag));
  endtask

  // an analyzed run outside the flow, as POST or a slice gives it
  task automatic analyzer_write(input int unsigned m, input cmb_verdict_e verdict,
                                input cmb_remap_t p, input bit seeded);
    ana_we[m]         = 1'b1;
    ana_seeded[m]     = seeded;
    ana[m].verdict    = verdict;
    ana[m].overflow   = 1'b0;
    ana[m].new_spares = 2'($countones(used_of(p, m_remap[m])) & 3);
    proposal[m]       = p;
    tick();
    ana_we     = '0;
    ana_seeded = '0;
    model_verdict(m, verdict, p, seeded);
    tick();
    if (pending[m] != m_pend_v[m]) begin
      fail($sformatf("macro %0d: pending %0b two cycles after the verdict, expected %0b", m,
                     pending[m], m_pend_v[m]));
    end
  endtask

  task automatic external_verdict(input int unsigned m, input cmb_verdict_e verdict,
                                  input cmb_remap_t p);
    analyzer_write(m, verdict, p, 1'b0);
  endtask

  task automatic seeded_verdict(input int unsigned m, input cmb_verdict_e verdict,
                                input cmb_remap_t p);
    analyzer_write(m, verdict, p, 1'b1);
  endtask

  task automatic restore(input int unsigned m, input cmb_remap_t s);
    restore_we   = 1'b1;
    restore_idx  = MACRO_IDX_W'(m);
    restore_data = s;
    tick();
    restore_we = 1'b0;
    m_field[m]   = m_field[m] | differs(clean(s), m_remap[m]);
    m_remap[m]   = clean(s);
    m_pend_v[m]  = 1'b0;
    m_recheck[m] = 1'b0;
    if (remap[m] != m_remap[m]) begin
      fail($sformatf("macro %0d: restored state %h, expected %h", m, remap[m], m_remap[m]));
    end
  endtask

  // defects known to the analyzer before a repair
  task automatic preset_defect(input int unsigned m, input logic [127:0] row0_cols,
                               input logic [127:0] row1_cols, input logic [MAX_ROWS-1:0] rows);
    cmb_defect_t d;
    logic [127:0] cols[2];
    int slot;
    cols[0] = row0_cols;
    cols[1] = row1_cols;
    d = '0;
    for (int k = 0; k < 2; k++) begin
      d.row_bad[k]  = cols[k] != '0;
      d.row_many[k] = $countones(cols[k]) > 1;
      for (int c = 127; c >= 0; c--) if (cols[k][c]) d.row_col[k] = COL_W'(c);
      m_row_known[m][k] = cols[k];
    end
    slot = 0;
    for (int r = 0; r < int'(MAX_ROWS); r++) begin
      if (rows[r] && slot < 2) begin
        d.col_bad[slot] = 1'b1;
        d.col_row[slot] = FUSE_ROW_W'(r);
        slot++;
      end
    end
    d.col_many = $countones(rows) > 2;
    m_col_known[m] = rows;
    preset_we   = 1'b1;
    preset_idx  = m;
    preset_data = d;
    tick();
    preset_we = 1'b0;
  endtask

  task automatic expect_final(input int unsigned m, input cmb_remap_t s, input logic [4:0] bits,
                              input string tag);
    if (remap[m] != s || origin[m] != cmb_origin_t'(bits)) begin
      fail($sformatf("%s: macro %0d state %h origin %05b, expected %h %05b", tag, m, remap[m],
                     origin[m], s, bits));
    end
  endtask

  task automatic load_fuses();
    latency_min = 1;
    latency_max = 2;
    apply_reset();
    check_load("fuses");
    for (int unsigned m = 0; m < NM; m++) m_remap[m] = cmb_remap_t'(expected_remap[m]);
    // the load check ends on a rising edge, the flow tasks drive on falling ones
    tick();
  endtask

  function automatic logic [127:0] cols_of(input int unsigned a, input int b);
    logic [127:0] v;
    v = '0;
    v[a] = 1'b1;
    if (b >= 0) v[b] = 1'b1;
    return v;
  endfunction

  task automatic flow_tests();
    cmb_remap_t s;
    int unsigned last;
    last = NM - 1;
    for (int unsigned m = 0; m < NM; m++) begin
      fuse_word[m] = '0;
      fuse_bad[m]  = 1'b0;
    end

    // repairable verdict, clean spare test and clean retest
    fuse_word[1] = make_word(1'b1, 5, 1'b0, 0, 1'b0, 0);
    load_fuses();
    window = '1;
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 5, 1'b1, 9, 1'b0, 0));
    script_q.push_back(verdict_t'{VERDICT_CLEAN, state(1'b1, 5, 1'b1, 9, 1'b0, 0)});
    run_repairs("clean repair");
    check_all("clean repair");
    expect_final(1, state(1'b1, 5, 1'b1, 9, 1'b0, 0), 5'b00010, "clean repair");

    // bad spare row, re-analysis with the entry moved to the other spare row
    fuse_word[1] = '0;
    load_fuses();
    f_row_bad[2][0] = cols_of(7, -1);
    window = '1;
    external_verdict(2, VERDICT_REPAIR, state(1'b1, 10, 1'b0, 0, 1'b0, 0));
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b0, 0, 1'b1, 10, 1'b0, 0)});
    script_q.push_back(verdict_t'{VERDICT_CLEAN, state(1'b0, 0, 1'b1, 10, 1'b0, 0)});
    run_repairs("bad spare row");
    check_all("bad spare row");
    expect_final(2, state(1'b0, 0, 1'b1, 10, 1'b0, 0), 5'b00010, "bad spare row");
    if (m_defect_writes != 1) fail("bad spare row: one defect write expected by the model");

    // a clean re-analysis drops the repair
    load_fuses();
    f_row_bad[1][1] = cols_of(0, 1);
    window = '1;
    external_verdict(1, VERDICT_REPAIR, state(1'b0, 0, 1'b1, 2, 1'b0, 0));
    script_q.push_back(verdict_t'{VERDICT_CLEAN, 32'h0});
    run_repairs("clean re-analysis");
    check_all("clean re-analysis");
    expect_final(1, '0, 5'b00000, "clean re-analysis");

    // a seeded unrepairable verdict keeps the repair and marks it for a re-analysis
    load_fuses();
    f_row_bad[0][0] = cols_of(2, -1);
    f_col_bad[0][6] = 1'b1;
    window = '0;
    external_verdict(0, VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b0, 0));
    seeded_verdict(0, VERDICT_UNREPAIRABLE, m_remap[0]);
    seeded_verdict(0, VERDICT_CLEAN, m_remap[0]);
    seeded_verdict(1, VERDICT_UNREPAIRABLE, m_remap[1]);
    repeat (2) tick();
    check_all("seeded unrepairable");
    expect_final(0, '0, 5'b01000, "seeded unrepairable");
    expect_final(1, '0, 5'b00000, "seeded unrepairable");
    if (!m_recheck[0] || m_recheck[1]) fail("seeded unrepairable: model disagrees");

    // the re-analysis counts, so two new bad cells after it make the macro unrepairable
    window = '1;
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b0, 0)});
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b0, 0, 1'b1, 3, 1'b1, 5)});
    run_repairs("marked repair");
    check_all("marked repair");
    expect_final(0, '0, 5'b10000, "marked repair");
    if (m_defect_writes != 2 || m_unrep_total != 1 || total_rechecks != 1 || flow_runs != 4) begin
      fail($sformatf("marked repair: %0d defect writes, %0d unrepairable, %0d runs",
                     m_defect_writes, m_unrep_total, flow_runs));
    end

    // a repairable verdict replaces a marked repair and its mark
    load_fuses();
    window = '0;
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b0, 0));
    seeded_verdict(1, VERDICT_UNREPAIRABLE, m_remap[1]);
    seeded_verdict(1, VERDICT_REPAIR, state(1'b1, 3, 1'b1, 7, 1'b0, 0));
    repeat (2) tick();
    check_all("mark replaced");
    window = '1;
    run_repairs("mark replaced");
    check_all("mark replaced");
    expect_final(1, state(1'b1, 3, 1'b1, 7, 1'b0, 0), 5'b00011, "mark replaced");
    if (total_rechecks != 1 || flow_runs != 2) begin
      fail("mark replaced: repair started with a re-analysis");
    end

    // a marked repair whose re-analysis is clean is dropped
    window = '0;
    external_verdict(2, VERDICT_REPAIR, state(1'b0, 0, 1'b1, 1, 1'b0, 0));
    seeded_verdict(2, VERDICT_UNREPAIRABLE, m_remap[2]);
    window = '1;
    script_q.push_back(verdict_t'{VERDICT_CLEAN, m_remap[2]});
    run_repairs("clean marked repair");
    check_all("clean marked repair");
    expect_final(2, '0, 5'b00000, "clean marked repair");

    // six runs: spare rows, re-analysis, spare column, re-analysis and two retests
    load_fuses();
    f_row_bad[1][0] = cols_of(4, -1);
    f_col_bad[1][9] = 1'b1;
    window = '1;
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 5, 1'b0, 0, 1'b0, 0));
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b0, 0, 1'b1, 5, 1'b1, 4)});
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b0, 0, 1'b1, 5, 1'b1, 4)});
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 7, 1'b1, 5, 1'b1, 4)});
    run_repairs("six runs");
    check_all("six runs");
    expect_final(1, state(1'b1, 7, 1'b1, 5, 1'b1, 4), 5'b00111, "six runs");
    if (flow_runs != 6) fail($sformatf("six runs: %0d runs", flow_runs));

    // six runs of a marked repair: re-analysis, spare rows, retest, spare column, re-analysis,
    // retest
    f_col_bad[2][1] = 1'b1;
    window = '0;
    external_verdict(2, VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b0, 0));
    seeded_verdict(2, VERDICT_UNREPAIRABLE, m_remap[2]);
    window = '1;
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b0, 0)});
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b1, 2)});
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b1, 2)});
    run_repairs("six runs, marked");
    check_all("six runs, marked");
    expect_final(2, state(1'b1, 3, 1'b0, 0, 1'b1, 2), 5'b00101, "six runs, marked");
    if (flow_runs != 6) fail($sformatf("six runs, marked: %0d runs", flow_runs));

    // an unseeded unrepairable verdict sets the unrepairable origin, a passing repair clears it
    load_fuses();
    window = '0;
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 2, 1'b0, 0, 1'b0, 0));
    external_verdict(1, VERDICT_UNREPAIRABLE, m_remap[1]);
    external_verdict(1, VERDICT_CLEAN, m_remap[1]);
    repeat (2) tick();
    check_all("unrepairable verdict");
    expect_final(1, '0, 5'b10000, "unrepairable verdict");
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 2, 1'b0, 0, 1'b0, 0));
    expect_final(1, '0, 5'b11000, "unrepairable verdict");
    window = '1;
    run_repairs("repair after an unrepairable verdict");
    check_all("repair after an unrepairable verdict");
    expect_final(1, state(1'b1, 2, 1'b0, 0, 1'b0, 0), 5'b00001,
                 "repair after an unrepairable verdict");
    if (seen_ana_unrep != 1) begin
      fail($sformatf("unrepairable verdict: %0d pulses for one analyzer result", seen_ana_unrep));
    end

    // a restore drops the pending repair and its mark
    load_fuses();
    window = '0;
    external_verdict(2, VERDICT_REPAIR, state(1'b1, 4, 1'b0, 0, 1'b0, 0));
    seeded_verdict(2, VERDICT_UNREPAIRABLE, m_remap[2]);
    external_verdict(3, VERDICT_REPAIR, state(1'b0, 0, 1'b0, 0, 1'b1, 1));
    restore(2, state(1'b0, 0, 1'b1, 6, 1'b0, 0));
    repeat (2) tick();
    check_all("restore drops the repair");
    expect_final(2, state(1'b0, 0, 1'b1, 6, 1'b0, 0), 5'b00010, "restore drops the repair");

    // a restore that lands as the flow picks its macro sends the flow back to idle
    window = '1;
    while (!rep_busy) tick();
    flow_macro = 3;
    restore(3, state(1'b1, 1, 1'b0, 0, 1'b0, 0));
    for (int c = 0; c < 20; c++) begin
      if (run_req || (c > 2 && rep_busy)) begin
        fail("restore race: the dropped repair was carried out");
        break;
      end
      tick();
    end
    flow_macro = -1;
    check_all("restore race");
    expect_final(3, state(1'b1, 1, 1'b0, 0, 1'b0, 0), 5'b00001, "restore race");

    // verdicts of other runs are ignored for the macro under repair
    load_fuses();
    f_row_bad[0][1] = cols_of(3, -1);
    foreign_writes = 1;
    window = '1;
    external_verdict(0, VERDICT_REPAIR, state(1'b0, 0, 1'b1, 8, 1'b1, 2));
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 8, 1'b0, 0, 1'b1, 2)});
    run_repairs("foreign verdicts");
    check_all("foreign verdicts");

    // an unrepairable verdict of another run leaves the origin of a dropped repair alone
    load_fuses();
    f_row_bad[1][0] = cols_of(5, -1);
    foreign_writes = 2;
    window = '1;
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 8, 1'b0, 0, 1'b0, 0));
    script_q.push_back(verdict_t'{VERDICT_CLEAN, m_remap[1]});
    run_repairs("foreign unrepairable verdicts");
    check_all("foreign unrepairable verdicts");
    expect_final(1, '0, 5'b00000, "foreign unrepairable verdicts");
    foreign_writes = 0;

    // retest fail, second round, second retest fail
    load_fuses();
    window = '1;
    external_verdict(last, VERDICT_REPAIR, state(1'b0, 0, 1'b0, 0, 1'b1, 3));
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 8, 1'b0, 0, 1'b1, 3)});
    script_q.push_back(verdict_t'{VERDICT_REPAIR, state(1'b1, 8, 1'b1, 9, 1'b1, 3)});
    run_repairs("second retest fail");
    check_all("second retest fail");
    expect_final(last, state(1'b1, 8, 1'b0, 0, 1'b1, 3), 5'b10101, "second retest fail");

    // a later repair that passes clears the unrepairable origin
    external_verdict(last, VERDICT_REPAIR, state(1'b1, 8, 1'b1, 9, 1'b1, 3));
    run_repairs("repair after unrepairable");
    check_all("repair after unrepairable");
    expect_final(last, state(1'b1, 8, 1'b1, 9, 1'b1, 3), 5'b00111, "repair after unrepairable");

    // an unrepairable retest in the first round
    external_verdict(last, VERDICT_REPAIR, state(1'b1, 8, 1'b1, 9, 1'b1, 4));
    script_q.push_back(verdict_t'{VERDICT_UNREPAIRABLE, state(1'b1, 8, 1'b1, 9, 1'b1, 4)});
    run_repairs("unrepairable retest");
    check_all("unrepairable retest");
    if (m_unrep_total != 2) fail("unrepairable retest: two repairs ended unrepairable");

    // a repair waits while its collar is in transparent mode, also one that needs no run before
    // its apply, and a later macro goes first
    load_fuses();
    window = '1;
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 4, 1'b0, 0, 1'b0, 0));
    run_repairs("spare rows tested");
    window = '0;
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 4, 1'b1, 9, 1'b0, 0));
    external_verdict(2, VERDICT_REPAIR, state(1'b0, 0, 1'b0, 0, 1'b1, 3));
    tt_busy[1] = 1'b1;
    tt_busy[2] = 1'b1;
    window = '1;
    for (int c = 0; c < 40; c++) begin
      tick();
      if (rep_busy || run_req || repair_evt) begin
        fail("transparent mode: a repair started while its collar was in transparent mode");
        break;
      end
    end
    tt_busy[2] = 1'b0;
    run_repairs("transparent mode, later macro");
    if (!pending[1] || remap[1] != state(1'b1, 4, 1'b0, 0, 1'b0, 0)) begin
      fail("transparent mode: macro 1 repaired while its collar was in transparent mode");
    end
    tt_busy[1] = 1'b0;
    run_repairs("transparent mode left");
    check_all("transparent mode left");
    expect_final(1, state(1'b1, 4, 1'b1, 9, 1'b0, 0), 5'b00011, "transparent mode left");
    if (flow_runs != 1) fail($sformatf("transparent mode left: %0d runs, expected 1", flow_runs));

    // and while the analyzer is busy, which may still be allocating a pass over the macro
    window = '0;
    external_verdict(3, VERDICT_REPAIR, state(1'b0, 0, 1'b0, 0, 1'b1, 2));
    ana_busy = 1'b1;
    window   = '1;
    for (int c = 0; c < 40; c++) begin
      tick();
      if (rep_busy || run_req || repair_evt) begin
        fail("busy analyzer: a repair started while the analyzer was busy");
        break;
      end
    end
    ana_busy = 1'b0;
    run_repairs("analyzer idle");
    check_all("analyzer idle");
    expect_final(3, state(1'b0, 0, 1'b0, 0, 1'b1, 2), 5'b00100, "analyzer idle");

    // an unrepairable re-analysis is one result, the flow's, with the latency of any other
    load_fuses();
    f_row_bad[2][0] = cols_of(4, -1);
    window = '1;
    external_verdict(2, VERDICT_REPAIR, state(1'b1, 6, 1'b0, 0, 1'b0, 0));
    script_q.push_back(verdict_t'{VERDICT_UNREPAIRABLE, m_remap[2]});
    run_repairs("unrepairable re-analysis");
    check_all("unrepairable re-analysis");
    expect_final(2, '0, 5'b10000, "unrepairable re-analysis");
    if (m_unrep_total != 1 || seen_ana_unrep != 0) begin
      fail($sformatf("unrepairable re-analysis: %0d flow and %0d analyzer results", seen_unrep,
                     seen_ana_unrep));
    end

    // repairs held outside the window, pend_o and the verdict rules
    fuse_word[1] = make_word(1'b1, 5, 1'b0, 0, 1'b1, 2);
    load_fuses();
    external_verdict(3, VERDICT_REPAIR, state(1'b1, 1, 1'b0, 0, 1'b0, 0));
    external_verdict(1, VERDICT_REPAIR, state(1'b1, 5, 1'b1, 12, 1'b1, 4));
    repeat (2) tick();
    if (pend[1] != state(1'b0, 0, 1'b1, 12, 1'b1, 4) || pend[3] != state(1'b1, 1, 1'b0, 0, 1'b0, 0))
    begin
      fail($sformatf("pend_o %h and %h", pend[1], pend[3]));
    end
    external_verdict(1, VERDICT_CLEAN, m_remap[1]);
    check_all("clean verdict keeps the repair");
    external_verdict(2, VERDICT_REPAIR, state(1'b1, 4, 1'b0, 0, 1'b0, 0));
    external_verdict(2, VERDICT_UNREPAIRABLE, m_remap[2]);
    external_verdict(0, VERDICT_REPAIR, state(1'b1, 4, 1'b0, 0, 1'b0, 0));
    external_verdict(0, VERDICT_REPAIR, state(1'b0, 0, 1'b1, 6, 1'b0, 0));
    repeat (2) tick();
    check_all("verdict rules");
    for (int c = 0; c < 100; c++) begin
      tick();
      if (rep_busy || run_req) begin
        fail("repair started outside the window");
        break;
      end
    end
    window = NM'(1) << 3;
    run_repairs("window of one macro");
    check_all("window of one macro");
    if (!pending[1] || !pending[0]) fail("repairs outside the window were not kept");
    window = '1;
    run_repairs("full window");
    check_all("full window");
    expect_final(1, state(1'b1, 5, 1'b1, 12, 1'b1, 4), 5'b00110, "full window");
    expect_final(0, state(1'b0, 0, 1'b1, 6, 1'b0, 0), 5'b00010, "full window");

    // restore writes and their origins
    fuse_word[1] = make_word(1'b1, 4, 1'b0, 0, 1'b1, 2);
    load_fuses();
    restore(1, state(1'b1, 4, 1'b1, 7, 1'b1, 2));
    restore(1, state(1'b1, 6, 1'b1, 7, 1'b0, 0));
    restore(0, m_remap[0]);
    repeat (2) tick();
    check_all("restore");
    expect_final(1, state(1'b1, 6, 1'b1, 7, 1'b0, 0), 5'b00111, "restore");
    external_verdict(0, VERDICT_REPAIR, state(1'b1, 3, 1'b0, 0, 1'b0, 0));
    restore(0, {1'b1, 11'd3, 1'b0, 11'h7ff, 1'b0, 7'h55});
    repeat (2) tick();
    check_all("restore under a pending repair");
    window = '1;
    run_repairs("restored repair");
    check_all("restored repair");

    // fuse entries stay fuse entries unless moved
    fuse_word[1] = '0;
    fuse_word[2] = make_word(1'b1, 4, 1'b0, 0, 1'b1, 2);
    fuse_word[3] = make_word(1'b1, 1, 1'b1, 2, 1'b1, 0);
    load_fuses();
    f_row_bad[2][0] = cols_of(1, 3);
    preset_defect(2, cols_of(1, 3), '0, '0);
    window = '1;
    external_verdict(2, VERDICT_REPAIR, state(1'b0, 0, 1'b1, 4, 1'b1, 2));
    external_verdict(3, VERDICT_REPAIR, state(1'b1, 1, 1'b1, 2, 1'b1, 5));
    run_repairs("moved entries");
    check_all("moved entries");
    expect_final(2, state(1'b0, 0, 1'b1, 4, 1'b1, 2), 5'b00011, "moved entries");
    expect_final(3, state(1'b1, 1, 1'b1, 2, 1'b1, 5), 5'b00100, "moved entries");

    // random verdicts, spare faults, windows and restores
    for (int iter = 0; iter < 30; iter++) begin
      if (iter % 6 == 0) begin
        for (int unsigned m = 0; m < NM; m++) fuse_word[m] = random_word(m, 0);
        for (int unsigned m = 0; m < NM; m++) fuse_bad[m] = 1'b0;
        load_fuses();
        random_verdicts = 1;
        for (int unsigned m = 0; m < NM; m++) begin
          int unsigned depth;
          int unsigned width;
          depth = macro_depth(CFG, m);
          width = macro_width(CFG, m);
          for (int k = 0; k < 2; k++) begin
            if ($urandom_range(0, 3) == 0) begin
              f_row_bad[m][k][$urandom_range(0, width)] = 1'b1;
              if ($urandom_range(0, 1) == 0) f_row_bad[m][k][$urandom_range(0, width)] = 1'b1;
            end
            if ($urandom_range(0, 5) == 0) f_row_reveal[m][k][$urandom_range(0, width)] = 1'b1;
          end
          if ($urandom_range(0, 3) == 0) begin
            repeat ($urandom_range(1, 4)) f_col_bad[m][$urandom_range(0, depth - 1)] = 1'b1;
          end
        end
      end
      window = '0;
      repeat ($urandom_range(1, 4)) begin
        int unsigned m;
        int unsigned roll;
        m    = $urandom_range(0, NM - 1);
        roll = $urandom_range(0, 9);
        if (roll < 5) external_verdict(m, VERDICT_REPAIR, random_state(m));
        else if (roll < 7) external_verdict(m, VERDICT_CLEAN, m_remap[m]);
        else if (roll < 8) external_verdict(m, VERDICT_UNREPAIRABLE, m_remap[m]);
        else seeded_verdict(m, VERDICT_UNREPAIRABLE, m_remap[m]);
      end
      if ($urandom_range(0, 3) == 0) begin
        int unsigned m;
        m = $urandom_range(0, NM - 1);
        restore(m, random_state(m));
      end
      repeat (2) tick();
      check_all($sformatf("random %0d before the window", iter));
      window = NM'($urandom());
      if (window == '0) window = '1;
      foreign_writes = $urandom_range(0, 1);
      run_repairs($sformatf("random %0d", iter));
      foreign_writes = 0;
      check_all($sformatf("random %0d", iter));
    end
    $display("tb_repair: %0d repair flows, %0d spare test runs, %0d re-analyses", total_flows,
             total_spare_tests, total_reanalyses);
    $display("tb_repair: %0d repairs applied, %0d unrepairable", total_repairs, total_unrep);
    $display("tb_repair: %0d marked repairs, %0d ignored verdicts, at most %0d runs a repair",
             total_rechecks, total_foreign, max_flow_runs);
    if (total_rechecks == 0 || total_foreign == 0) begin
      fail("marked repairs or ignored verdicts not reached");
    end
  endtask

  initial begin
    rst_n       = 1'b0;
    latency_min = 1;
    latency_max = 1;
    for (int unsigned m = 0; m < NM; m++) begin
      fuse_word[m] = '0;
      fuse_bad[m]  = 1'b0;
    end

    // blank fuses
    apply_reset();
    check_load("blank");

    // clean words at the shortest latency
    for (int unsigned m = 0; m < NM; m++) begin
      int unsigned depth;
      int unsigned width;
      depth = macro_depth(CFG, m);
      width = macro_width(CFG, m);
      fuse_word[m] = make_word(
          1'b1,
          $urandom_range(
              0, depth / 2 - 1
          ),
          1'b1,
          $urandom_range(
              depth / 2, depth - 1
          ),
          1'b1,
          $urandom_range(
              0, width)
      );
      fuse_bad[m] = 1'b0;
    end
    apply_reset();
    check_load("clean");

    // boundaries of each check, cycled over the macros
    for (int unsigned m = 0; m < NM; m++) begin
      int unsigned depth;
      int unsigned width;
      depth = macro_depth(CFG, m);
      width = macro_width(CFG, m);
      fuse_bad[m] = 1'b0;
      case (m % 10)
        0: fuse_word[m] = make_word(1'b1, depth - 1, 1'b1, 0, 1'b1, width);
        1: fuse_word[m] = make_word(1'b1, depth % 2048, 1'b0, 0, 1'b1, width + 1);
        2: fuse_word[m] = make_word(1'b1, 5, 1'b1, 5, 1'b0, 0);
        3: fuse_word[m] = make_word(1'b0, 5, 1'b1, 5, 1'b0, 127);
        4: fuse_word[m] = make_word(1'b1, 2047, 1'b1, 2047, 1'b1, 0);
        5: fuse_word[m] = make_word(1'b0, 2047, 1'b0, 1234, 1'b0, 127);
        6: fuse_word[m] = make_word(1'b1, 1, 1'b1, 2, 1'b1, 127);
        7: begin
          fuse_word[m] = make_word(1'b1, 0, 1'b1, 1, 1'b1, 0);
          fuse_bad[m]  = 1'b1;
        end
        8: fuse_word[m] = make_word(1'b0, 0, 1'b1, depth - 1, 1'b1, 0);
        default: fuse_word[m] = make_word(1'b1, 2047, 1'b1, depth - 1, 1'b0, 3);
      endcase
    end
    latency_max = 3;
    apply_reset();
    check_load("boundaries");

    // every word read with an error
    for (int unsigned m = 0; m < NM; m++) fuse_bad[m] = 1'b1;
    latency_min = 2;
    latency_max = 5;
    apply_reset();
    check_load("all errors");

    // random words, latencies and error rates
    for (int iter = 0; iter < 40; iter++) begin
      int unsigned err_pct;
      err_pct = $urandom_range(0, 30);
      for (int unsigned m = 0; m < NM; m++) fuse_word[m] = random_word(m, err_pct);
      latency_min = $urandom_range(1, 3);
      latency_max = latency_min + $urandom_range(0, MAX_LATENCY - 3);
      apply_reset();
      check_load($sformatf("random %0d", iter));
    end

    // reset in the middle of a load, off the clock edge
    for (int iter = 0; iter < 10; iter++) begin
      for (int unsigned m = 0; m < NM; m++) fuse_word[m] = random_word(m, 10);
      latency_min = 1;
      latency_max = 6;
      apply_reset();
      repeat ($urandom_range(1, NM * 3)) @(posedge clk);
      #3;
      rst_n = 1'b0;
      #1;
      if (remap != '0 || fuse_err_flags != '0 || done || fuse_req) begin
        $error("state kept across an asynchronous reset");
        errors++;
      end
      for (int unsigned m = 0; m < NM; m++) fuse_word[m] = random_word(m, 10);
      apply_reset();
      check_load($sformatf("reset mid-load %0d", iter));
    end

    // repair flow
    flow_tests();

    if (errors == 0) $display("tb_repair: PASS");
    else $fatal(1, "tb_repair: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (4000000) @(posedge clk);
    $fatal(1, "timeout");
    $finish;
  end

endmodule
