module tb;

  import cmb_pkg::*;

`ifdef CMB_SMALL
  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
`else
  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
`endif
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned NL = CFG.max_active;
  localparam int unsigned RESULT_LIMIT = 64;
  localparam int unsigned RANDOM_MAPS = 300;

  logic clk;
  logic rst_n;
  logic run_start;
  logic [NM-1:0] run_mask;
  logic run_analyzed;
  cmb_fail_rec_t [NM-1:0] rec;
  logic run_done;
  logic run_aborted;
  cmb_remap_t [NM-1:0] remap;
  cmb_remap_t [NM-1:0] pend;
  logic [NM-1:0] ana_we;
  logic [NM-1:0] ana_seeded;
  logic defect_we;
  logic [MACRO_IDX_W-1:0] defect_macro;
  cmb_defect_t defect_in;
  cmb_defect_t [NM-1:0] defect_out;
  logic busy;
  cmb_ana_t [NM-1:0] ana;
  cmb_remap_t [NM-1:0] proposal;
  logic tt_start;
  logic [4:0] tt_macro;
  cmb_fail_rec_t tt_rec;
  logic tt_end;

  cmb_bira #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_start_i    (run_start),
      .run_mask_i     (run_mask),
      .run_analyzed_i (run_analyzed),
      .rec_i          (rec),
      .run_done_i     (run_done),
      .run_aborted_i  (run_aborted),
      .remap_i        (remap),
      .pend_i         (pend),
      .defect_we_i    (defect_we),
      .defect_macro_i (defect_macro),
      .defect_i       (defect_in),
      .tt_pass_start_i(tt_start),
      .tt_macro_i     (tt_macro),
      .tt_rec_i       (tt_rec),
      .tt_pass_end_i  (tt_end),
      .defect_o       (defect_out),
      .busy_o         (busy),
      .ana_o          (ana),
      .ana_we_o       (ana_we),
      .ana_seeded_o   (ana_seeded),
      .proposal_o     (proposal)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;
  int unsigned checks = 0;

  // result writes: every word shown must come with its write strobe, in its first cycle
  int unsigned writes[NM];
  cmb_ana_t ana_last[NM];
  bit seeded_seen[NM];

  always @(negedge clk) begin
    for (int unsigned m = 0; m < NM; m++) begin
      if (rst_n && ana_we[m]) begin
        writes[m]++;
        seeded_seen[m] = ana_seeded[m];
        if (ana[m].verdict == VERDICT_NONE) begin
          $error("macro %0d written without a verdict", m);
          errors++;
        end
      end
      if (rst_n && ana_seeded[m] && !ana_we[m]) begin
        $error("macro %0d seeded flag without a write", m);
        errors++;
      end
      if (rst_n && !ana_we[m] && ana[m] != ana_last[m] && ana[m].verdict != VERDICT_NONE) begin
        $error("macro %0d result %b shown without a write", m, ana[m]);
        errors++;
      end
      ana_last[m] = ana[m];
    end
  end

  task automatic clear_writes();
    for (int unsigned m = 0; m < NM; m++) writes[m] = 0;
  endtask

  // the write of the last lane is counted at the negedge the caller stands on
  task automatic expect_writes(string name, logic [NM-1:0] macros);
    #1;
    checks++;
    for (int unsigned m = 0; m < NM; m++) begin
      if (writes[m] != (macros[m] ? 1 : 0)) begin
        $error("%s: macro %0d written %0d times, expected %0d", name, m, writes[m], macros[m]);
        errors++;
      end
    end
    clear_writes();
  endtask

  // the two macros most cases use, and the last one for lane binding
  localparam int unsigned MA = 0;
  localparam int unsigned MB = 1;
  localparam int unsigned MZ = NM - 1;
  localparam int unsigned MT = (CFG.num_hist > 2) ? 2 : MB;
  localparam int unsigned WA = macro_width(CFG, MA);
  localparam int unsigned WB = macro_width(CFG, MB);

  // stimulus helpers
  function automatic cmb_remap_t rmap(bit v0, int unsigned r0, bit v1, int unsigned r1, bit cv,
                                      int unsigned c);
    cmb_remap_t value;
    value.row0_valid = v0;
    value.row0       = FUSE_ROW_W'(r0);
    value.row1_valid = v1;
    value.row1       = FUSE_ROW_W'(r1);
    value.col_valid  = cv;
    value.col        = COL_W'(c);
    return value;
  endfunction

  function automatic cmb_ana_t verdict(cmb_verdict_e kind, bit overflow, int unsigned spares);
    cmb_ana_t value;
    value.verdict    = kind;
    value.overflow   = overflow;
    value.new_spares = 2'(spares);
    return value;
  endfunction

  // records of idle lanes and passing reads carry random fields
  task automatic quiet_records();
    for (int unsigned m = 0; m < NM; m++) begin
      rec[m]       = cmb_fail_rec_t'({$urandom, $urandom});
      rec[m].valid = 1'b0;
    end
    tt_rec       = cmb_fail_rec_t'({$urandom, $urandom});
    tt_rec.valid = 1'b0;
  endtask

  task automatic put(int unsigned m, int unsigned row, int unsigned col, bit multi = 1'b0);
    rec[m].valid = 1'b1;
    rec[m].fail  = 1'b1;
    rec[m].multi = multi;
    rec[m].row   = ROW_W'(row);
    rec[m].col   = COL_W'(col);
  endtask

  task automatic put_pass(int unsigned m, int unsigned row);
    rec[m].valid = 1'b1;
    rec[m].fail  = 1'b0;
    rec[m].multi = 1'b0;
    rec[m].row   = ROW_W'(row);
    rec[m].col   = COL_W'($urandom_range(0, 63));
  endtask

  // transparent passes
  task automatic tt_begin(int unsigned m);
    @(negedge clk);
    tt_start = 1'b1;
    tt_macro = 5'(m);
    @(negedge clk);
    tt_start = 1'b0;
    tt_macro = 5'($urandom);
    quiet_records();
    repeat (3) @(negedge clk);
  endtask

  task automatic tt_put(int unsigned row, int unsigned col, bit multi = 1'b0);
    tt_rec.valid = 1'b1;
    tt_rec.fail  = 1'b1;
    tt_rec.multi = multi;
    tt_rec.row   = ROW_W'(row);
    tt_rec.col   = COL_W'(col);
  endtask

  // the end pulse goes with the current record, as the last check of a pass does
  task automatic tt_finish();
    int unsigned cycles;
    tt_end = 1'b1;
    @(negedge clk);
    tt_end = 1'b0;
    quiet_records();
    cycles = 1;
    while (busy && cycles <= RESULT_LIMIT + 8) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles > RESULT_LIMIT) begin
      $error("pass allocation took %0d cycles after the pass end", cycles);
      errors++;
    end
  endtask

  task automatic step();
    @(negedge clk);
    quiet_records();
  endtask

  task automatic start_run(logic [NM-1:0] mask, bit analyzed = 1'b1);
    @(negedge clk);
    run_start    = 1'b1;
    run_mask     = mask;
    run_analyzed = analyzed;
    @(negedge clk);
    run_start    = 1'b0;
    run_mask     = NM'({$urandom});
    run_analyzed = 1'b0;
    quiet_records();
    // records reach the analyzer two cycles after the start at the earliest
    @(negedge clk);
  endtask

  // ends a run; with same_cycle the current records go with run_done
  task automatic end_run(bit aborted = 1'b0, bit same_cycle = 1'b0);
    int unsigned cycles;
    if (!same_cycle) step();
    run_done    = 1'b1;
    run_aborted = aborted;
    @(negedge clk);
    run_done    = 1'b0;
    run_aborted = 1'b0;
    quiet_records();
    cycles = 1;
    while (busy) begin
      @(negedge clk);
      cycles++;
      if (cycles > RESULT_LIMIT + 8) break;
    end
    if (cycles > RESULT_LIMIT) begin
      $error("analysis took %0d cycles after run_done", cycles);
      errors++;
    end
  endtask

  task automatic set_defect(int unsigned m, cmb_defect_t value);
    @(negedge clk);
    defect_we    = 1'b1;
    defect_macro = MACRO_IDX_W'(m);
    defect_in    = value;
    @(negedge clk);
    defect_we = 1'b0;
    defect_in = cmb_defect_t'({$urandom, $urandom});
  endtask

  bit skip_overflow = 1'b0;

  task automatic expect_result(string name, int unsigned m, cmb_ana_t want, cmb_remap_t want_prop);
    cmb_ana_t seen;
    // fields of invalid entries read as zero
    if (!want_prop.row0_valid) want_prop.row0 = '0;
    if (!want_prop.row1_valid) want_prop.row1 = '0;
    if (!want_prop.col_valid) want_prop.col = '0;
    checks++;
    seen = ana[m];
    if (skip_overflow) begin
      seen.overflow = 1'b0;
      want.overflow = 1'b0;
    end
    if (seen !== want) begin
      $error("%s: macro %0d result %b, expected %b", name, m, ana[m], want);
      errors++;
    end
    if (proposal[m] !== want_prop) begin
      $error("%s: macro %0d proposal %h, expected %h", name, m, proposal[m], want_prop);
      errors++;
    end
  endtask

  // the seeded flag of the last write of a macro, which may be counted at this negedge
  task automatic expect_seeded(string name, int unsigned m, bit want);
    #1;
    checks++;
    if (seeded_seen[m] !== want) begin
      $error("%s: macro %0d written with seeded %b, expected %b", name, m, seeded_seen[m], want);
      errors++;
    end
  endtask

  task automatic expect_defect(string name, int unsigned m, cmb_defect_t want);
    checks++;
    if (defect_out[m] !== want) begin
      $error("%s: macro %0d defect %h, expected %h", name, m, defect_out[m], want);
      errors++;
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int unsigned m = 0; m < NM; m++) begin
      if (ana[m] !== '0 || proposal[m] !== '0 || defect_out[m] !== '0) begin
        $error("macro %0d not cleared by reset", m);
        errors++;
      end
    end
    if (busy !== 1'b0) begin
      $error("busy after reset");
      errors++;
    end
  endtask

  // independent solver for maps without existing repairs or spare defects and with at most
  // eight distinct cells, so that the store cannot overflow
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic             multi;
  } cell_t;

  // a pending repair forces its rows and its column
  task automatic best_repair(input cell_t cells[$], input int unsigned width, input cmb_remap_t held,
                             output cmb_ana_t want, output cmb_remap_t want_prop);
    int unsigned best_cost;
    int unsigned best_col;
    bit found;
    int unsigned best_rows[$];
    want      = verdict(VERDICT_CLEAN, 0, 0);
    want_prop = '0;
    if (cells.size() == 0) return;
    found     = 1'b0;
    best_cost = 0;
    best_col  = 0;
    // the existing state (column width) first, then every failing column upward
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned u = 0; u <= width; u++) begin
        int unsigned rows[$];
        int unsigned cost;
        bit used;
        if (pass == 0 && u != width) continue;
        if (pass == 1 && u == width) continue;
        if (held.col_valid && 32'(held.col) != u) continue;
        used = (pass == 0) || held.col_valid;
        foreach (cells[i]) if (32'(cells[i].col) == u) used = 1'b1;
        if (!used) continue;
        if (held.row0_valid) rows.push_back(32'(held.row0));
        if (held.row1_valid && !(held.row0_valid && held.row0 == held.row1)) begin
          rows.push_back(32'(held.row1));
        end
        foreach (cells[i]) begin
          if (32'(cells[i].col) != u || cells[i].multi) begin
            bit seen;
            seen = 1'b0;
            foreach (rows[k]) if (rows[k] == 32'(cells[i].row)) seen = 1'b1;
            if (!seen) rows.push_back(32'(cells[i].row));
          end
        end
        if (rows.size() > 2) continue;
        cost = rows.size() + (pass == 1 ? 1 : 0);
        if (!found || cost < best_cost) begin
          found     = 1'b1;
          best_cost = cost;
          best_col  = u;
          best_rows = rows;
        end
      end
    end
    if (!found) begin
      want = verdict(VERDICT_UNREPAIRABLE, 0, 0);
      return;
    end
    want = verdict(VERDICT_REPAIR, 0, best_cost);
    best_rows.sort();
    if (best_col != width) want_prop = rmap(0, 0, 0, 0, 1, best_col);
    if (best_rows.size() > 0) begin
      want_prop.row0_valid = 1'b1;
      want_prop.row0       = FUSE_ROW_W'(best_rows[0]);
    end
    if (best_rows.size() > 1) begin
      want_prop.row1_valid = 1'b1;
      want_prop.row1       = FUSE_ROW_W'(best_rows[1]);
    end
  endtask

  // one random map on each lane of a full run, records repeated and shuffled
  task automatic random_run(int unsigned iteration, bit with_pending);
    logic [NM-1:0] mask;
    cmb_remap_t held_lines[NM];
    int unsigned macros[$];
    cell_t cells[NL][$];
    cmb_fail_rec_t stream[NL][$];
    int unsigned longest;
    mask = '0;
    while (macros.size() < NL) begin
      int unsigned m;
      m = $urandom_range(0, NM - 1);
      if (!mask[m]) begin
        mask[m] = 1'b1;
        macros.push_back(m);
      end
    end
    macros.sort();
    longest = 0;
    for (int unsigned l = 0; l < NL; l++) begin
      int unsigned count;
      int unsigned span;
      count = $urandom_range(0, 8);
      span  = $urandom_range(2, 6);
      for (int unsigned i = 0; i < count; i++) begin
        cell_t draw;
        bit seen;
        draw.row   = ROW_W'($urandom_range(0, span));
        draw.col   = COL_W'($urandom_range(0, span));
        draw.multi = ($urandom_range(0, 9) == 0);
        seen       = 1'b0;
        for (int k = 0; k < cells[l].size(); k++) begin
          if (cells[l][k].row == draw.row && cells[l][k].col == draw.col) begin
            cells[l][k].multi = cells[l][k].multi || draw.multi;
            seen = 1'b1;
          end
        end
        if (!seen) cells[l].push_back(draw);
        repeat ($urandom_range(
            1, 3
        )) begin
          cmb_fail_rec_t r;
          r       = '0;
          r.valid = 1'b1;
          r.fail  = 1'b1;
          r.multi = draw.multi;
          r.row   = ROW_W'(draw.row);
          r.col   = COL_W'(draw.col);
          stream[l].push_back(r);
        end
      end
      stream[l].shuffle();
      if (stream[l].size() > longest) longest = stream[l].size();
    end
    for (int unsigned m = 0; m < NM; m++) begin
      remap[m] = '0;
      pend[m]  = '0;
      if (with_pending && $urandom_range(0, 2) != 0) begin
        pend[m] = cmb_remap_t'($urandom);
        pend[m].row0 = FUSE_ROW_W'($urandom_range(0, 6));
        pend[m].row1 = FUSE_ROW_W'($urandom_range(0, 6));
        pend[m].col  = COL_W'($urandom_range(0, 6));
        if (pend[m].row1 == pend[m].row0) pend[m].row1_valid = 1'b0;
      end
      held_lines[m] = pend[m];
    end
    clear_writes();
    start_run(mask);
    for (int unsigned t = 0; t < longest; t++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        if (t < stream[l].size()) begin
          rec[macros[l]] = stream[l][t];
        end else if ($urandom_range(0, 1) == 1) begin
          put_pass(macros[l], $urandom_range(0, 7));
        end
      end
      if (t + 1 < longest) step();
      // the lines are taken at the binding, so later changes are not seen
      if (with_pending && t == 0 && longest > 1) begin
        for (int unsigned m = 0; m < NM; m++) pend[m] = cmb_remap_t'($urandom);
      end
    end
    end_run(1'b0, $urandom_range(0, 1) == 1);
    expect_writes($sformatf("random %0d", iteration), mask);
    for (int unsigned l = 0; l < NL; l++) begin
      cmb_ana_t   want;
      cmb_remap_t want_prop;
      cmb_remap_t held;
      held = '0;
      if (with_pending) held = held_lines[macros[l]];
      best_repair(cells[l], macro_width(CFG, macros[l]), held, want, want_prop);
      // Whether too many must-repair lines set the overflow flag depends on the record order,
      // which this solver does not follow, so the flag is not compared for unrepairable maps
      // here. The directed cases check it exactly.
      skip_overflow = want.verdict == VERDICT_UNREPAIRABLE;
      expect_result($sformatf("random %0d lane %0d", iteration, l), macros[l], want, want_prop);
      skip_overflow = 1'b0;
      expect_seeded($sformatf("random %0d lane %0d", iteration, l), macros[l],
                    held.row0_valid || held.row1_valid || held.col_valid);
    end
  endtask

  initial begin
    cmb_defect_t d;
    rst_n        = 1'b0;
    run_start    = 1'b0;
    run_mask     = '0;
    run_analyzed = 1'b0;
    run_done     = 1'b0;
    run_aborted  = 1'b0;
    defect_we    = 1'b0;
    defect_macro = '0;
    defect_in    = '0;
    remap        = '0;
    pend         = '0;
    tt_start     = 1'b0;
    tt_macro     = '0;
    tt_end       = 1'b0;
    quiet_records();
    reset_dut();

    // clean run, passing reads only
    start_run(NM'(1) << MA);
    repeat (5) begin
      put_pass(MA, $urandom_range(0, 15));
      step();
    end
    end_run();
    expect_result("clean", MA, verdict(VERDICT_CLEAN, 0, 0), '0);
    expect_result("outside the run", MB, '0, '0);

    // one row failing in two columns: the row is must-repair, the column spare is no help
    start_run(NM'(1) << MA);
    put(MA, 5, 2);
    step();
    put(MA, 5, 6);
    end_run();
    expect_result("row in two columns", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 5, 0, 0, 0, 0));

    // three stuck cells read three times each: merged, then the lowest column and two rows
    start_run(NM'(1) << MA);
    for (int unsigned k = 0; k < 3; k++) begin
      put(MA, 1, 1);
      step();
      put(MA, 4, 3);
      step();
      put(MA, 9, 5);
      step();
    end
    end_run();
    expect_result("three stuck cells", MA, verdict(VERDICT_REPAIR, 0, 3), rmap(1, 4, 1, 9, 1, 1));

    // a record every cycle on one row and then one column, on two lanes in lockstep
    start_run((NM'(1) << MA) | (NM'(1) << MB));
    put(MA, 7, 3);
    put(MB, 2, 9);
    step();
    put(MA, 7, 5);
    put(MB, 3, 9);
    step();
    put(MA, 2, 9);
    put(MB, 4, 9);
    step();
    put(MA, 3, 9);
    put(MB, 2, 9);
    step();
    put(MA, 4, 9);
    put(MB, 5, 1);
    step();
    put(MA, 7, 9);
    put(MB, 5, 1);
    step();
    put(MA, 5, 9);
    put(MB, 5, 9);
    step();
    put(MA, 7, 1);
    put(MB, 6, 2);
    end_run(1'b0, 1'b1);
    expect_result("back to back, row and column", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(
                  1, 7, 0, 0, 1, 9));
    expect_result("back to back, column", MB, verdict(VERDICT_REPAIR, 0, 3), rmap(1, 5, 1, 6, 1, 9
                  ));

    // a record every cycle on one draw, then a multi-bit fail on it
    start_run(NM'(1) << MA);
    repeat (4) begin
      put(MA, 8, 4);
      step();
    end
    put(MA, 8, 4, 1'b1);
    step();
    put(MA, 8, 4);
    end_run();
    expect_result("multi-bit on a stored draw", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  1, 8, 0, 0, 0, 0));

    // a multi-bit fail in a must-repair column still needs its row
    start_run(NM'(1) << MA);
    put(MA, 1, 4);
    step();
    put(MA, 2, 4);
    step();
    put(MA, 3, 4);
    step();
    put(MA, 6, 4, 1'b1);
    end_run();
    expect_result("multi-bit in a must-repair column", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(
                  1, 6, 0, 0, 1, 4));

    // nine distinct cells overflow the store
    start_run(NM'(1) << MA);
    for (int unsigned i = 0; i < 9; i++) begin
      put(MA, i, i);
      step();
    end
    end_run();
    expect_result("overflow", MA, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);

    // eight distinct cells fill the store without overflow and cannot be repaired
    start_run(NM'(1) << MA);
    for (int unsigned i = 0; i < 8; i++) begin
      put(MA, i, i);
      step();
    end
    end_run();
    expect_result("full store", MA, verdict(VERDICT_UNREPAIRABLE, 0, 0), '0);

    // three must-repair rows
    start_run(NM'(1) << MA);
    put(MA, 1, 0, 1'b1);
    step();
    put(MA, 2, 0, 1'b1);
    step();
    put(MA, 3, 5, 1'b1);
    end_run();
    expect_result("three must-repair rows", MA, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);

    // two must-repair columns
    start_run(NM'(1) << MA);
    for (int unsigned i = 0; i < 3; i++) begin
      put(MA, 10 + i, 2);
      step();
      put(MA, 20 + i, 3);
      step();
    end
    end_run();
    expect_result("two must-repair columns", MA, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);

    // a must-repair column other than the existing column entry
    remap[MA] = rmap(0, 0, 0, 0, 1, 5);
    start_run(NM'(1) << MA);
    put(MA, 1, 2);
    step();
    put(MA, 2, 2);
    step();
    put(MA, 3, 2);
    end_run();
    expect_result("column entry taken", MA, verdict(VERDICT_UNREPAIRABLE, 0, 0), remap[MA]);

    // a fail in physical column W with a column entry: the spare column is bad there
    remap[MA] = rmap(0, 0, 0, 0, 1, 3);
    start_run(NM'(1) << MA);
    put(MA, 12, WA);
    end_run();
    expect_result("fail in the spare column", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  1, 12, 0, 0, 1, 3));

    // a fail in a remapped row: its spare row is bad at that column, the entry moves
    remap[MA] = rmap(1, 10, 0, 0, 0, 0);
    start_run(NM'(1) << MA);
    put(MA, 10, 4);
    end_run();
    expect_result("fail in a remapped row", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  0, 10, 1, 10, 0, 0));
    d            = '0;
    d.row_bad[0] = 1'b1;
    d.row_col[0] = COL_W'(4);
    expect_defect("fail in a remapped row", MA, d);

    // the same spare row bad again in the same column, now with both spares in use: it stays
    // usable only with a column entry on that column
    remap[MA] = rmap(1, 10, 1, 20, 0, 0);
    start_run(NM'(1) << MA);
    put(MA, 10, 4);
    end_run();
    expect_result("spare row usable with the column entry", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  1, 10, 1, 20, 1, 4));
    expect_defect("spare row usable with the column entry", MA, d);

    // moved entry or column entry at equal cost: the lower column wins
    remap[MA] = rmap(1, 10, 0, 0, 0, 0);
    start_run(NM'(1) << MA);
    put(MA, 15, 7);
    step();
    put(MA, 10, 4);
    end_run();
    expect_result("move against column", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(1, 10, 1, 15, 1, 4
                  ));

    // two columns failing in one remapped row within a run
    set_defect(MA, '0);
    remap[MA] = rmap(1, 10, 0, 0, 0, 0);
    start_run(NM'(1) << MA);
    put(MA, 10, 2);
    step();
    put(MA, 10, 5);
    end_run();
    expect_result("remapped row in two columns", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  0, 10, 1, 10, 0, 0));
    d             = '0;
    d.row_bad[0]  = 1'b1;
    d.row_many[0] = 1'b1;
    d.row_col[0]  = COL_W'(2);
    expect_defect("remapped row in two columns", MA, d);
    set_defect(MA, '0);
    remap[MA] = '0;

    // a second column in a spare row marks it bad in many columns
    set_defect(MB, '0);
    d            = '0;
    d.row_bad[1] = 1'b1;
    d.row_col[1] = COL_W'(3);
    set_defect(MB, d);
    expect_defect("defect write", MB, d);
    remap[MB] = rmap(0, 0, 1, 20, 0, 0);
    start_run(NM'(1) << MB);
    put(MB, 20, 6);
    end_run();
    expect_result("spare row bad in two columns", MB, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  1, 20, 0, 20, 0, 0));
    d.row_many[1] = 1'b1;
    expect_defect("spare row bad in two columns", MB, d);
    remap[MB] = '0;

    // spare-column bad rows must be served once the spare column carries data
    remap[MA] = '0;
    d = '0;
    d.col_bad = 2'b11;
    d.col_row[0] = FUSE_ROW_W'(6);
    d.col_row[1] = FUSE_ROW_W'(8);
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 1, 2);
    step();
    put(MA, 4, 2);
    step();
    put(MA, 7, 2);
    end_run();
    expect_result("spare-column bad rows", MA, verdict(VERDICT_REPAIR, 0, 3), rmap(1, 6, 1, 8, 1, 2
                  ));
    expect_defect("spare-column bad rows", MA, d);

    // with the existing column entry, one spare-column bad row and one fail
    remap[MA]    = rmap(0, 0, 0, 0, 1, 5);
    d            = '0;
    d.col_bad[0] = 1'b1;
    d.col_row[0] = FUSE_ROW_W'(6);
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 3, 2);
    end_run();
    expect_result("spare-column bad row, column entry", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(
                  1, 3, 1, 6, 1, 5));

    // a spare-column bad row that is also a failing row costs one spare
    start_run(NM'(1) << MA);
    put(MA, 6, 2);
    end_run();
    expect_result("spare-column bad row fails", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  1, 6, 0, 0, 1, 5));

    // a record naming the same spare-column row twice asks for one spare row
    d.col_bad    = 2'b11;
    d.col_row[1] = FUSE_ROW_W'(6);
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 3, 2);
    end_run();
    expect_result("spare-column bad row named twice", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(
                  1, 3, 1, 6, 1, 5));

    // a spare column bad in many rows cannot carry data
    d.col_many = 1'b1;
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 3, 2);
    end_run();
    expect_result("spare column bad in many rows", MA, verdict(VERDICT_UNREPAIRABLE, 0, 0),
                  remap[MA]);
    set_defect(MA, '0);
    remap[MA] = '0;

    // a spare row bad in one column is usable once that column is the column entry
    d              = '0;
    d.row_bad[0]   = 1'b1;
    d.row_col[0]   = COL_W'(5);
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 3, 1, 1'b1);
    step();
    put(MA, 8, 6, 1'b1);
    end_run();
    expect_result("spare row bad column as column entry", MA, verdict(VERDICT_REPAIR, 0, 3), rmap(
                  1, 3, 1, 8, 1, 5));
    expect_defect("spare row bad column as column entry", MA, d);

    // both spare rows bad in the same column
    d.row_bad[1] = 1'b1;
    d.row_col[1] = COL_W'(5);
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 3, 1, 1'b1);
    step();
    put(MA, 8, 6, 1'b1);
    end_run();
    expect_result("both spare rows bad in one column", MA, verdict(VERDICT_REPAIR, 0, 3), rmap(
                  1, 3, 1, 8, 1, 5));

    // spare rows bad in different columns leave one spare row for the must-repair row, and of
    // equal spare-row columns the lower one is taken
    d.row_col[0] = COL_W'(7);
    d.row_col[1] = COL_W'(2);
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 4, 7, 1'b1);
    end_run();
    expect_result("spare rows bad in different columns", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(
                  0, 0, 1, 4, 1, 2));

    // two must-repair rows then find no column
    start_run(NM'(1) << MA);
    put(MA, 3, 1, 1'b1);
    step();
    put(MA, 8, 6, 1'b1);
    end_run();
    expect_result("spare rows bad in different columns, two rows", MA, verdict(
                  VERDICT_UNREPAIRABLE, 0, 0), '0);

    // a spare row bad in many columns is no candidate
    d            = '0;
    d.row_bad[0] = 1'b1;
    d.row_many[0] = 1'b1;
    d.row_col[0] = COL_W'(5);
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 3, 1, 1'b1);
    end_run();
    expect_result("spare row bad in many columns", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  0, 0, 1, 3, 0, 0));
    start_run(NM'(1) << MA);
    put(MA, 3, 1, 1'b1);
    step();
    put(MA, 8, 6, 1'b1);
    end_run();
    expect_result("spare row bad in many columns, two rows", MA, verdict(VERDICT_UNREPAIRABLE, 0, 0
                  ), '0);

    // with a valid column entry the spare-row column is not tried
    d            = '0;
    d.row_bad[0] = 1'b1;
    d.row_col[0] = COL_W'(5);
    set_defect(MA, d);
    remap[MA] = rmap(0, 0, 0, 0, 1, 2);
    start_run(NM'(1) << MA);
    put(MA, 3, 1, 1'b1);
    step();
    put(MA, 8, 6, 1'b1);
    end_run();
    expect_result("spare-row column beside a column entry", MA, verdict(VERDICT_UNREPAIRABLE, 0, 0
                  ), rmap(0, 0, 0, 0, 1, 2));
    set_defect(MA, '0);
    remap[MA] = '0;

    // an aborted run leaves the result cleared and the defects alone
    start_run(NM'(1) << MA);
    put(MA, 3, 3);
    step();
    put(MA, 3, 4);
    end_run(1'b1);
    expect_result("aborted", MA, '0, '0);
    expect_defect("aborted", MA, '0);

    // a run that is not analyzed is ignored, records and all
    start_run(NM'(1) << MA);
    put(MA, 3, 3);
    end_run();
    expect_result("before the ignored run", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 3, 0, 0, 0, 0
                  ));
    start_run(NM'(1) << MA, 1'b0);
    if (busy) begin
      $error("busy in a run that is not analyzed");
      errors++;
    end
    put(MA, 9, 9);
    step();
    put(MA, 10, 9, 1'b1);
    end_run();
    expect_result("ignored run", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 3, 0, 0, 0, 0));

    // binding: the highest macro of a mask gets the last lane
    begin
      logic [NM-1:0] mask;
      mask = (NM'(1) << MB) | (NM'(1) << MZ);
      start_run(mask);
      put(MZ, 2, 1);
      put(MB, 4, 3);
      step();
      put(MZ, 3, 1);
      end_run();
      expect_result("binding, low macro", MB, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 4, 0, 0, 0, 0
                    ));
      expect_result("binding, high macro", MZ, verdict(VERDICT_REPAIR, 0, 1), rmap(0, 0, 0, 0, 1, 1
                    ));
      expect_result("binding, macro outside", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(
                    1, 3, 0, 0, 0, 0));
    end

    // reset clears results and defects, also in the middle of an analysis
    set_defect(MA, d);
    start_run(NM'(1) << MA);
    put(MA, 3, 3);
    step();
    run_done = 1'b1;
    @(negedge clk);
    run_done = 1'b0;
    repeat (4) @(negedge clk);
    if (!busy) begin
      $error("analysis over too early for the reset check");
      errors++;
    end
    reset_dut();
    start_run(NM'(1) << MA);
    put(MA, 3, 3);
    end_run();
    expect_result("after reset", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 3, 0, 0, 0, 0));

    // transparent pass with a row failing in two columns
    tt_begin(MB);
    tt_put(6, 2);
    step();
    step();
    tt_put(6, 5);
    tt_finish();
    expect_result("pass, one row", MB, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 6, 0, 0, 0, 0));
    expect_result("pass, other macro", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 3, 0, 0, 0, 0));

    // three multi-bit fails give three must-repair rows
    tt_begin(MB);
    tt_put(1, 0, 1'b1);
    step();
    tt_put(2, 0, 1'b1);
    step();
    tt_put(3, 5, 1'b1);
    step();
    tt_finish();
    expect_result("pass, unrepairable", MB, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);

    // a clean pass leaves the result alone
    tt_begin(MB);
    repeat (4) step();
    tt_finish();
    expect_result("clean pass", MB, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);

    // a pass cut short leaves the result alone, and its fails do not reach the next pass
    tt_begin(MB);
    tt_put(4, 4);
    step();
    tt_put(4, 6);
    step();
    repeat (4) step();
    if (busy) begin
      $error("busy after a pass cut short");
      errors++;
    end
    expect_result("pass cut short", MB, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);
    tt_begin(MB);
    tt_put(9, 1);
    tt_finish();
    expect_result("pass after one cut short", MB, verdict(VERDICT_REPAIR, 0, 1), rmap(
                  1, 9, 0, 0, 0, 0));

    // a fail in a remapped row moves the entry, and the spare defects stay as they are
    remap[MB] = rmap(1, 10, 0, 0, 0, 0);
    tt_begin(MB);
    tt_put(10, 4);
    tt_finish();
    expect_result("pass, remapped row", MB, verdict(VERDICT_REPAIR, 0, 1), rmap(0, 10, 1, 10, 0, 0
                  ));
    expect_defect("pass, remapped row", MB, '0);
    remap[MB] = '0;

    // run and pass allocations due together, the pass landing on each step of the run
    for (int unsigned k = 0; k < 4; k++) begin
      tt_begin(MT);
      start_run((NM'(1) << MA) | (NM'(1) << MZ));
      put(MA, 2, 7);
      put(MZ, 5, 1);
      tt_put(8 + k, 3, 1'b1);
      step();
      put(MZ, 5, 3);
      run_done = 1'b1;
      tt_end   = (k == 0);
      @(negedge clk);
      run_done = 1'b0;
      quiet_records();
      for (int unsigned j = 1; j <= k; j++) begin
        tt_end = (j == k);
        @(negedge clk);
      end
      tt_end = 1'b0;
      repeat (RESULT_LIMIT) @(negedge clk);
      if (busy) begin
        $error("busy after run and pass allocations");
        errors++;
      end
      expect_result($sformatf("together %0d, run lane 0", k), MA, verdict(VERDICT_REPAIR, 0, 1),
                    rmap(1, 2, 0, 0, 0, 0));
      expect_result($sformatf("together %0d, run lane 1", k), MZ, verdict(VERDICT_REPAIR, 0, 1),
                    rmap(1, 5, 0, 0, 0, 0));
      expect_result($sformatf("together %0d, pass", k), MT, verdict(VERDICT_REPAIR, 0, 1), rmap(
                    1, 8 + k, 0, 0, 0, 0));
    end

    // a pass ending in the cycle of a launch
    tt_begin(MT);
    tt_put(12, 2, 1'b1);
    tt_end    = 1'b1;
    run_start = 1'b1;
    run_mask  = NM'(1) << MA;
    run_analyzed = 1'b1;
    @(negedge clk);
    tt_end    = 1'b0;
    run_start = 1'b0;
    run_analyzed = 1'b0;
    quiet_records();
    repeat (2) @(negedge clk);
    put(MA, 3, 3);
    end_run();
    expect_result("pass at launch, run", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 3, 0, 0, 0, 0));
    expect_result("pass at launch, pass", MT, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 12, 0, 0, 0, 0
                  ));

    // one write per result, an identical verdict included
    clear_writes();
    repeat (2) begin
      start_run(NM'(1) << MA);
      put(MA, 5, 2);
      step();
      put(MA, 5, 6);
      end_run();
      expect_result("same verdict again", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 5, 0, 0, 0, 0));
      expect_writes("same verdict again", NM'(1) << MA);
    end
    start_run(NM'(1) << MA);
    put(MA, 5, 2);
    end_run(1'b1);
    expect_writes("aborted run", '0);
    start_run(NM'(1) << MA, 1'b0);
    put(MA, 5, 2);
    end_run();
    expect_writes("run not analyzed", '0);
    repeat (2) begin
      tt_begin(MB);
      tt_put(1, 0, 1'b1);
      step();
      tt_put(2, 0, 1'b1);
      step();
      tt_put(3, 5, 1'b1);
      tt_finish();
      expect_result("same pass verdict again", MB, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);
      expect_writes("same pass verdict again", NM'(1) << MB);
    end
    tt_begin(MB);
    repeat (3) step();
    tt_finish();
    expect_writes("clean pass", '0);

    // a pending row absorbs the fails on it and stays in the proposal
    pend[MA] = rmap(1, 5, 0, 0, 0, 0);
    start_run(NM'(1) << MA);
    put(MA, 5, 2);
    step();
    put(MA, 9, 2);
    step();
    put(MA, 12, 2);
    end_run();
    expect_result("pending row", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(1, 5, 0, 0, 1, 2));
    expect_seeded("pending row", MA, 1'b1);
    expect_writes("pending row", NM'(1) << MA);

    // row 1 and the column of a pending repair, on the second lane, the first lane without one
    pend[MA] = rmap(1, 3, 1, 4, 1, 6);
    pend[MB] = '0;
    pend[MZ] = rmap(0, 0, 1, 7, 1, 3);
    start_run((NM'(1) << MB) | (NM'(1) << MZ));
    put(MZ, 7, 1);
    put(MB, 2, 5);
    step();
    put(MZ, 4, 3);
    step();
    put(MZ, 8, 3);
    end_run();
    expect_result("pending on lane 1", MZ, verdict(VERDICT_REPAIR, 0, 2), rmap(1, 7, 0, 0, 1, 3));
    expect_result("no pending on lane 0", MB, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 2, 0, 0, 0, 0
                  ));
    expect_result("pending outside the run", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(
                  1, 5, 0, 0, 1, 2));
    expect_seeded("pending on lane 1", MZ, 1'b1);
    expect_seeded("no pending on lane 0", MB, 1'b0);
    expect_writes("pending on lane 1", (NM'(1) << MB) | (NM'(1) << MZ));

    // pending lines alone are no fail
    pend[MA] = rmap(1, 5, 1, 6, 1, 2);
    start_run(NM'(1) << MA);
    repeat (3) begin
      put_pass(MA, $urandom_range(0, 15));
      step();
    end
    end_run();
    expect_result("pending without fails", MA, verdict(VERDICT_CLEAN, 0, 0), '0);
    expect_seeded("pending without fails", MA, 1'b1);
    expect_writes("pending without fails", NM'(1) << MA);

    // two pending rows and a third must-repair row
    pend[MA] = rmap(1, 5, 1, 6, 0, 0);
    start_run(NM'(1) << MA);
    put(MA, 8, 1, 1'b1);
    end_run();
    expect_result("third row beside pending rows", MA, verdict(VERDICT_UNREPAIRABLE, 1, 0), '0);
    expect_seeded("third row beside pending rows", MA, 1'b1);
    expect_writes("third row beside pending rows", NM'(1) << MA);

    // a pending column alone seeds the lane, and the next run without one does not
    pend[MA] = rmap(0, 0, 0, 0, 1, 4);
    start_run(NM'(1) << MA);
    put(MA, 9, 4, 1'b1);
    end_run();
    expect_result("pending column", MA, verdict(VERDICT_REPAIR, 0, 2), rmap(1, 9, 0, 0, 1, 4));
    expect_seeded("pending column", MA, 1'b1);
    expect_writes("pending column", NM'(1) << MA);
    pend[MA] = '0;
    start_run(NM'(1) << MA);
    put(MA, 9, 4, 1'b1);
    end_run();
    expect_result("pending column gone", MA, verdict(VERDICT_REPAIR, 0, 1), rmap(1, 9, 0, 0, 0, 0));
    expect_seeded("pending column gone", MA, 1'b0);
    expect_writes("pending column gone", NM'(1) << MA);
    pend[MZ] = '0;

    // the transparent lane, with a fail in the first cycle the binding allows
    pend[MB] = rmap(1, 6, 1, 9, 0, 0);
    repeat (2) begin
      @(negedge clk);
      tt_start = 1'b1;
      tt_macro = 5'(MB);
      @(negedge clk);
      tt_start = 1'b0;
      tt_macro = 5'($urandom);
      quiet_records();
      @(negedge clk);
      tt_put(6, 1);
      step();
      tt_put(9, 3);
      step();
      tt_put(11, 4);
      tt_finish();
      expect_result("pass with pending rows", MB, verdict(VERDICT_REPAIR, 0, 3), rmap(
                    1, 6, 1, 9, 1, 4));
      expect_seeded("pass with pending rows", MB, 1'b1);
      expect_writes("pass with pending rows", NM'(1) << MB);
    end

    // a pending repair that appears after the pass start is not taken
    pend[MB] = '0;
    tt_begin(MB);
    pend[MB] = rmap(1, 6, 1, 9, 0, 0);
    tt_put(6, 1);
    step();
    tt_put(9, 3);
    step();
    tt_put(11, 4);
    tt_finish();
    expect_result("pending after the pass start", MB, verdict(VERDICT_REPAIR, 0, 3), rmap(
                  1, 9, 1, 11, 1, 1));
    expect_seeded("pending after the pass start", MB, 1'b0);
    expect_writes("pending after the pass start", NM'(1) << MB);
    pend[MB] = '0;

    // random maps on full runs against the solver above, then with pending repairs
    for (int unsigned i = 0; i < RANDOM_MAPS; i++) begin
      random_run(i, 1'b0);
    end
    for (int unsigned i = 0; i < RANDOM_MAPS; i++) begin
      random_run(RANDOM_MAPS + i, 1'b1);
    end
    for (int unsigned m = 0; m < NM; m++) pend[m] = '0;

    if (errors == 0) $display("tb_bira: PASS (%0d checks)", checks);
    else $fatal(1, "tb_bira: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
