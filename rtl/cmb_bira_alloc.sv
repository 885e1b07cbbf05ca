module cmb_bira_alloc #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned STORE = CFG.fail_store,
    localparam int unsigned ROW_BITS = cmb_pkg::addr_width(cmb_pkg::max_depth(CFG))
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [cmb_pkg::MACRO_IDX_W-1:0] macro_i,
    input logic [cmb_pkg::COL_W-1:0] width_i,
    input logic fail_i,
    input logic overflow_i,
    input logic unrepairable_i,
    input logic [STORE-1:0] entry_valid_i,
    input logic [STORE-1:0][ROW_BITS-1:0] entry_row_i,
    input logic [STORE-1:0][cmb_pkg::COL_W-1:0] entry_col_i,
    input logic [1:0] must_row_valid_i,
    input logic [1:0][ROW_BITS-1:0] must_row_i,
    input logic must_col_valid_i,
    input logic [cmb_pkg::COL_W-1:0] must_col_i,
    input logic [1:0] spare_bad_i,
    input logic [1:0] spare_many_i,
    input logic [1:0][cmb_pkg::COL_W-1:0] spare_col_i,
    input cmb_pkg::cmb_remap_t remap_i,
    input cmb_pkg::cmb_defect_t defect_i,
    input logic seeded_i,
    output logic valid_o,
    output logic [cmb_pkg::MACRO_IDX_W-1:0] macro_o,
    output cmb_pkg::cmb_ana_t ana_o,
    output cmb_pkg::cmb_remap_t proposal_o,
    output cmb_pkg::cmb_defect_t defect_o,
    output logic seeded_o
);

  import cmb_pkg::*;

  // candidate 0 keeps the column state, then one per stored column, the must-repair column and
  // the bad column of each spare row
  localparam int unsigned SPARE_CAND = STORE + 2;
  localparam int unsigned NUM_CAND = STORE + 4;
  localparam int unsigned NUM_ITEMS = STORE + 4;
  localparam int unsigned KEY_W = 1 + 2 + 1 + 1 + COL_W;

  typedef logic [FUSE_ROW_W-1:0] row_t;
  typedef logic [COL_W-1:0] col_t;

  typedef struct packed {
    logic [MACRO_IDX_W-1:0]         macro;
    col_t                           width;
    logic                           fail;
    logic                           overflow;
    logic                           unrepairable;
    logic [STORE-1:0]               entry_valid;
    logic [STORE-1:0][ROW_BITS-1:0] entry_row;
    logic [STORE-1:0][COL_W-1:0]    entry_col;
    logic [1:0]                     must_row_valid;
    logic [1:0][ROW_BITS-1:0]       must_row;
    logic                           must_col_valid;
    col_t                           must_col;
    cmb_remap_t                     remap;
    cmb_defect_t                    defect;
    logic                           seeded;
  } snap_t;

  typedef struct packed {
    logic       blocked;
    logic [1:0] cost;
    logic       new_col;
    logic       spare_col;
    col_t       col;
  } cand_key_t;

  // the column fields of the repair state play no part here
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic served(cmb_remap_t remap, row_t row);
    return (remap.row0_valid && (remap.row0 == row)) || (remap.row1_valid && (remap.row1 == row));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // a spare row can serve a row when all its bad columns are the unused column
  function automatic logic usable(logic many, logic bad, col_t bad_col, col_t unused_col);
    return !many && (!bad || (bad_col == unused_col));
  endfunction

  function automatic logic [1:0] count_sat(logic [NUM_ITEMS-1:0] bits);
    logic [1:0] count;
    count = '0;
    for (int unsigned i = 0; i < NUM_ITEMS; i++) begin
      if (bits[i] && count != 2'd3) count = count + 2'd1;
    end
    return count;
  endfunction

  // stage a: lane snapshot
  logic valid_a;
  snap_t snap_a;
  logic [1:0] spare_bad_a;
  logic [1:0] spare_many_a;
  col_t [1:0] spare_col_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a <= 1'b0;
    end else begin
      valid_a <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      snap_a.macro          <= macro_i;
      snap_a.width          <= width_i;
      snap_a.fail           <= fail_i;
      snap_a.overflow       <= overflow_i;
      snap_a.unrepairable   <= unrepairable_i;
      snap_a.entry_valid    <= entry_valid_i;
      snap_a.entry_row      <= entry_row_i;
      snap_a.entry_col      <= entry_col_i;
      snap_a.must_row_valid <= must_row_valid_i;
      snap_a.must_row       <= must_row_i;
      snap_a.must_col_valid <= must_col_valid_i;
      snap_a.must_col       <= must_col_i;
      snap_a.remap          <= remap_i;
      snap_a.defect         <= defect_i;
      snap_a.seeded         <= seeded_i;
      spare_bad_a           <= spare_bad_i;
      spare_many_a          <= spare_many_i;
      spare_col_a           <= spare_col_i;
    end
  end

  // stage b: merged defects, served lines and per-candidate compares
  snap_t snap_m;
  logic [STORE-1:0] macro_cell_m;
  logic [1:0] must_need_m;
  logic [1:0] spare_col_need_m;
  logic [1:0][STORE-1:0] spare_col_eq_entry_m;
  logic [1:0][1:0] spare_col_eq_must_m;
  logic spare_col_pair_m;
  logic [NUM_CAND-1:0] cand_en_m;
  col_t [NUM_CAND-1:0] cand_col_m;
  logic [NUM_CAND-1:0][STORE-1:0] col_differs_m;
  logic [NUM_CAND-1:0][1:0] usable_m;
  logic [NUM_CAND-1:0] must_col_ok_m;
  logic [NUM_CAND-1:0] at_width_m;

  always_comb begin
    snap_m = snap_a;
    for (int unsigned k = 0; k < 2; k++) begin
      snap_m.defect.row_bad[k] = snap_a.defect.row_bad[k] || spare_bad_a[k];
      snap_m.defect.row_many[k] = snap_a.defect.row_many[k] || spare_many_a[k] ||
          (snap_a.defect.row_bad[k] && spare_bad_a[k] &&
           (snap_a.defect.row_col[k] != spare_col_a[k]));
      if (!snap_a.defect.row_bad[k] && spare_bad_a[k]) begin
        snap_m.defect.row_col[k] = spare_col_a[k];
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < STORE; e++) begin
      macro_cell_m[e] = snap_m.entry_valid[e] && !served(snap_m.remap, row_t'(snap_m.entry_row[e]));
    end
    for (int unsigned k = 0; k < 2; k++) begin
      must_need_m[k] = snap_m.must_row_valid[k] &&
          !served(snap_m.remap, row_t'(snap_m.must_row[k]));
      spare_col_need_m[k] = snap_m.defect.col_bad[k] &&
          !served(snap_m.remap, snap_m.defect.col_row[k]);
      for (int unsigned e = 0; e < STORE; e++) begin
        spare_col_eq_entry_m[k][e] = snap_m.defect.col_row[k] == row_t'(snap_m.entry_row[e]);
      end
      for (int unsigned j = 0; j < 2; j++) begin
        spare_col_eq_must_m[k][j] = snap_m.defect.col_row[k] == row_t'(snap_m.must_row[j]);
      end
    end
    spare_col_pair_m = snap_m.defect.col_row[0] == snap_m.defect.col_row[1];

    cand_en_m[0] = 1'b1;
    cand_col_m[0] = snap_m.remap.col_valid ? snap_m.remap.col : snap_m.width;
    for (int unsigned e = 0; e < STORE; e++) begin
      cand_en_m[1+e]  = snap_m.entry_valid[e] && !snap_m.remap.col_valid;
      cand_col_m[1+e] = snap_m.entry_col[e];
    end
    cand_en_m[STORE+1]  = snap_m.must_col_valid && !snap_m.remap.col_valid;
    cand_col_m[STORE+1] = snap_m.must_col;

    // a spare row bad in one column alone becomes usable with that column as the column entry
    for (int unsigned k = 0; k < 2; k++) begin
      cand_en_m[SPARE_CAND+k] = snap_m.defect.row_bad[k] && !snap_m.defect.row_many[k] &&
          !snap_m.remap.col_valid;
      cand_col_m[SPARE_CAND+k] = snap_m.defect.row_col[k];
    end

    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      for (int unsigned e = 0; e < STORE; e++) begin
        col_differs_m[c][e] = snap_m.entry_col[e] != cand_col_m[c];
      end
      for (int unsigned k = 0; k < 2; k++) begin
        usable_m[c][k] = usable(
          snap_m.defect.row_many[k],
          snap_m.defect.row_bad[k],
          snap_m.defect.row_col[k],
          cand_col_m[c]
        );
      end
      must_col_ok_m[c] = !snap_m.must_col_valid || (snap_m.must_col == cand_col_m[c]);
      at_width_m[c]    = cand_col_m[c] == snap_m.width;
    end
  end

  logic valid_b;
  snap_t snap_b;
  logic [STORE-1:0] macro_cell_b;
  logic [1:0] must_need_b;
  logic [1:0] spare_col_need_b;
  logic [1:0][STORE-1:0] spare_col_eq_entry_b;
  logic [1:0][1:0] spare_col_eq_must_b;
  logic spare_col_pair_b;
  logic [NUM_CAND-1:0] cand_en_b;
  col_t [NUM_CAND-1:0] cand_col_b;
  logic [NUM_CAND-1:0][STORE-1:0] col_differs_b;
  logic [NUM_CAND-1:0][1:0] usable_b;
  logic [NUM_CAND-1:0] must_col_ok_b;
  logic [NUM_CAND-1:0] at_width_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b <= 1'b0;
    end else begin
      valid_b <= valid_a;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_a) begin
      snap_b               <= snap_m;
      macro_cell_b         <= macro_cell_m;
      must_need_b          <= must_need_m;
      spare_col_need_b     <= spare_col_need_m;
      spare_col_eq_entry_b <= spare_col_eq_entry_m;
      spare_col_eq_must_b  <= spare_col_eq_must_m;
      spare_col_pair_b     <= spare_col_pair_m;
      cand_en_b            <= cand_en_m;
      cand_col_b           <= cand_col_m;
      col_differs_b        <= col_differs_m;
      usable_b             <= usable_m;
      must_col_ok_b        <= must_col_ok_m;
      at_width_b           <= at_width_m;
    end
  end

  // stage c: rows each candidate leaves to the spare rows
  logic [NUM_CAND-1:0] feasible_m;
  logic [NUM_CAND-1:0][1:0] cost_m;
  cand_key_t [NUM_CAND-1:0] key_m;
  logic [NUM_CAND-1:0][NUM_ITEMS-1:0] need_m;
  logic [NUM_CAND-1:0][1:0] move_m;
  logic [NUM_CAND-1:0][1:0] free_m;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      logic [STORE-1:0] need_entry;
      logic [1:0] need_spare_col;
      logic spare_col_active;
      logic [1:0] valid_row;
      logic [1:0] use_ok;
      logic move_ok;
      logic [1:0] need_count;
      logic [1:0] free_count;

      need_entry = macro_cell_b & col_differs_b[c];
      spare_col_active = !at_width_b[c];
      for (int unsigned k = 0; k < 2; k++) begin
        need_spare_col[k] = spare_col_active && spare_col_need_b[k] &&
            !(|(spare_col_eq_entry_b[k] & need_entry)) &&
            !(|(spare_col_eq_must_b[k] & must_need_b));
      end
      need_spare_col[1] = need_spare_col[1] && !(spare_col_pair_b && need_spare_col[0]);
      need_m[c] = {need_spare_col, must_need_b, need_entry};

      // an entry whose spare row went bad moves to the other spare row
      valid_row = {snap_b.remap.row1_valid, snap_b.remap.row0_valid};
      use_ok = usable_b[c];
      move_m[c] = valid_row & ~use_ok;
      move_ok = !(move_m[c][0] && (valid_row[1] || !use_ok[1])) &&
          !(move_m[c][1] && (valid_row[0] || !use_ok[0]));
      free_m[c][0] = !valid_row[0] && use_ok[0] && !move_m[c][1];
      free_m[c][1] = !valid_row[1] && use_ok[1] && !move_m[c][0];

      need_count = count_sat(need_m[c]);
      free_count = 2'(free_m[c][0]) + 2'(free_m[c][1]);

      feasible_m[c] = cand_en_b[c] && must_col_ok_b[c] && move_ok && (need_count <= free_count) &&
          !(spare_col_active && snap_b.defect.col_many) && !snap_b.overflow &&
          !snap_b.unrepairable;
      cost_m[c] = 2'(c != 0) + 2'(move_m[c][0]) + 2'(move_m[c][1]) + need_count;

      // blocked candidates compare on the flag alone, so their unset columns never reach the compare
      key_m[c] = '0;
      key_m[c].blocked = !feasible_m[c];
      if (feasible_m[c]) begin
        key_m[c].cost      = cost_m[c];
        key_m[c].new_col   = c != 0;
        key_m[c].spare_col = c >= SPARE_CAND;
        key_m[c].col       = cand_col_b[c];
      end
    end
  end

  logic valid_c;
  snap_t snap_c;
  cand_key_t [NUM_CAND-1:0] key_c;
  logic [NUM_CAND-1:0][NUM_ITEMS-1:0] need_c;
  logic [NUM_CAND-1:0][1:0] move_c;
  logic [NUM_CAND-1:0][1:0] free_c;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c <= 1'b0;
    end else begin
      valid_c <= valid_b;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_b) begin
      snap_c <= snap_b;
      key_c  <= key_m;
      need_c <= need_m;
      move_c <= move_m;
      free_c <= free_m;
    end
  end

  // stage d: fewest new spares, then the existing column state, then the fail columns before the
  // spare-row columns, then the lowest column
  // all pairs are compared at once, and the earliest of equal keys wins
  logic [NUM_CAND-1:0] best;
  cand_key_t best_key;
  logic [NUM_ITEMS-1:0] best_need;
  logic [1:0] best_move;
  logic [1:0] best_free;

  always_comb begin
    best_key  = '0;
    best_need = '0;
    best_move = '0;
    best_free = '0;
    for (int unsigned c = 0; c < NUM_CAND; c++) begin
      best[c] = 1'b1;
      for (int unsigned d = 0; d < NUM_CAND; d++) begin
        if (d < c && !(KEY_W'(key_c[c]) < KEY_W'(key_c[d]))) best[c] = 1'b0;
        if (d > c && !(KEY_W'(key_c[c]) <= KEY_W'(key_c[d]))) best[c] = 1'b0;
      end
      if (best[c]) begin
        best_key  = best_key | key_c[c];
        best_need = best_need | need_c[c];
        best_move = best_move | move_c[c];
        best_free = best_free | free_c[c];
      end
    end
  end

  logic valid_d;
  snap_t snap_d;
  logic found_d;
  logic new_col_d;
  col_t col_d;
  logic [1:0] cost_d;
  logic [NUM_ITEMS-1:0] need_d;
  logic [1:0] move_d;
  logic [1:0] free_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_d <= 1'b0;
    end else begin
      valid_d <= valid_c;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_c) begin
      snap_d    <= snap_c;
      found_d   <= !best_key.blocked;
      new_col_d <= best_key.new_col;
      col_d     <= best_key.col;
      cost_d    <= best_key.cost;
      need_d    <= best_need;
      move_d    <= best_move;
      free_d    <= best_free;
    end
  end

  // stage e: proposal and verdict
  row_t [NUM_ITEMS-1:0] item_row;
  row_t first_row;
  row_t second_row;
  row_t low_row;
  row_t high_row;
  logic [1:0] need_count_d;
  cmb_remap_t repair;

  always_comb begin
    logic found_first;
    logic found_second;
    for (int unsigned e = 0; e < STORE; e++) begin
      item_row[e] = row_t'(snap_d.entry_row[e]);
    end
    item_row[STORE]   = row_t'(snap_d.must_row[0]);
    item_row[STORE+1] = row_t'(snap_d.must_row[1]);
    item_row[STORE+2] = snap_d.defect.col_row[0];
    item_row[STORE+3] = snap_d.defect.col_row[1];

    first_row    = '0;
    second_row   = '0;
    found_first  = 1'b0;
    found_second = 1'b0;
    for (int unsigned i = 0; i < NUM_ITEMS; i++) begin
      if (need_d[i] && !found_first) begin
        first_row   = item_row[i];
        found_first = 1'b1;
      end else if (need_d[i] && !found_second) begin
        second_row   = item_row[i];
        found_second = 1'b1;
      end
    end
    need_count_d = count_sat(need_d);
  end

  // stage e: picked rows registered, then ordered and placed
  logic              valid_e;
  snap_t             snap_e;
  logic              found_e;
  logic              new_col_e;
  logic  [COL_W-1:0] col_e;
  logic  [      1:0] cost_e;
  logic  [      1:0] move_e;
  logic  [      1:0] free_e;
  row_t              first_e;
  row_t              second_e;
  logic  [      1:0] need_count_e;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_e <= 1'b0;
    end else begin
      valid_e <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_d) begin
      snap_e       <= snap_d;
      found_e      <= found_d;
      new_col_e    <= new_col_d;
      col_e        <= col_d;
      cost_e       <= cost_d;
      move_e       <= move_d;
      free_e       <= free_d;
      first_e      <= first_row;
      second_e     <= second_row;
      need_count_e <= need_count_d;
    end
  end

  always_comb begin
    if (need_count_e == 2'd2 && second_e < first_e) begin
      low_row  = second_e;
      high_row = first_e;
    end else begin
      low_row  = first_e;
      high_row = second_e;
    end
  end

  always_comb begin
    repair = snap_e.remap;
    if (new_col_e) begin
      repair.col_valid = 1'b1;
      repair.col       = col_e;
    end
    if (move_e[0]) begin
      repair.row0_valid = 1'b0;
      repair.row1_valid = 1'b1;
      repair.row1       = snap_e.remap.row0;
    end
    if (move_e[1]) begin
      repair.row1_valid = 1'b0;
      repair.row0_valid = 1'b1;
      repair.row0       = snap_e.remap.row1;
    end
    if (free_e[0] && need_count_e != 2'd0) begin
      repair.row0_valid = 1'b1;
      repair.row0       = low_row;
    end
    if (free_e[1] && need_count_e != 2'd0) begin
      if (!free_e[0]) begin
        repair.row1_valid = 1'b1;
        repair.row1       = low_row;
      end else if (need_count_e == 2'd2) begin
        repair.row1_valid = 1'b1;
        repair.row1       = high_row;
      end
    end
  end

  cmb_ana_t   ana_d;
  cmb_remap_t proposal_d;

  always_comb begin
    ana_d      = '0;
    proposal_d = snap_e.remap;
    if (!snap_e.fail) begin
      ana_d.verdict = VERDICT_CLEAN;
    end else if (!found_e) begin
      ana_d.verdict  = VERDICT_UNREPAIRABLE;
      ana_d.overflow = snap_e.overflow;
    end else begin
      ana_d.verdict    = VERDICT_REPAIR;
      ana_d.new_spares = cost_e;
      proposal_d       = repair;
    end
  end

  // stage f: registered result, so the row pick does not reach the result registers
  logic       valid_f;
  snap_t      snap_f;
  cmb_ana_t   ana_f;
  cmb_remap_t proposal_f;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_f <= 1'b0;
    end else begin
      valid_f <= valid_e;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_e) begin
      snap_f     <= snap_e;
      ana_f      <= ana_d;
      proposal_f <= proposal_d;
    end
  end

  assign valid_o    = valid_f;
  assign macro_o    = snap_f.macro;
  assign defect_o   = snap_f.defect;
  assign seeded_o   = snap_f.seeded;
  assign ana_o      = ana_f;
  assign proposal_o = proposal_f;

`ifndef SYNTHESIS
  // the checkers read only part of the snapshot
  // verilator lint_off UNUSEDSIGNAL

  // independent check that a proposal covers every recorded fail
  function automatic logic covers(snap_t snap, cmb_remap_t prop);
    col_t unused_col;
    logic ok;
    unused_col = prop.col_valid ? prop.col : snap.width;
    ok = 1'b1;
    if (snap.remap.col_valid && !(prop.col_valid && prop.col == snap.remap.col)) ok = 1'b0;
    if (snap.remap.row0_valid && !served(prop, snap.remap.row0)) ok = 1'b0;
    if (snap.remap.row1_valid && !served(prop, snap.remap.row1)) ok = 1'b0;
    if (prop.row0_valid && prop.row1_valid && prop.row0 == prop.row1) ok = 1'b0;
    for (int unsigned k = 0; k < 2; k++) begin
      if ((k == 0 ? prop.row0_valid : prop.row1_valid) && !usable(
              snap.defect.row_many[k], snap.defect.row_bad[k], snap.defect.row_col[k], unused_col
          )) begin
        ok = 1'b0;
      end
    end
    if (snap.must_col_valid && snap.must_col != unused_col) ok = 1'b0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (snap.must_row_valid[k] && !served(prop, row_t'(snap.must_row[k]))) ok = 1'b0;
      if (unused_col != snap.width && snap.defect.col_bad[k] && !served(
              prop, snap.defect.col_row[k]
          )) begin
        ok = 1'b0;
      end
    end
    if (unused_col != snap.width && snap.defect.col_many) ok = 1'b0;
    for (int unsigned e = 0; e < STORE; e++) begin
      if (snap.entry_valid[e] && !served(
              prop, row_t'(snap.entry_row[e])
          ) && snap.entry_col[e] != unused_col) begin
        ok = 1'b0;
      end
    end
    return ok && !snap.overflow && !snap.unrepairable;
  endfunction

  function automatic int unsigned spares_added(snap_t snap, cmb_remap_t prop);
    int unsigned count;
    count = (prop.col_valid && !snap.remap.col_valid) ? 1 : 0;
    if (prop.row0_valid && !(snap.remap.row0_valid && snap.remap.row0 == prop.row0)) count++;
    if (prop.row1_valid && !(snap.remap.row1_valid && snap.remap.row1 == prop.row1)) count++;
    return count;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_repair_covers :
  assert property (valid_o && ana_o.verdict == VERDICT_REPAIR |-> covers(snap_f, proposal_o));

  a_repair_count :
  assert property (valid_o && ana_o.verdict == VERDICT_REPAIR |-> spares_added(
      snap_f, proposal_o
  ) == 32'(ana_o.new_spares));

  a_overflow_unrepairable :
  assert property (valid_o && ana_o.overflow |-> ana_o.verdict == VERDICT_UNREPAIRABLE);

  a_one_best :
  assert property (valid_c |-> $onehot(best));

  a_verdict_written :
  assert property (valid_o |-> ana_o.verdict != VERDICT_NONE);

  a_existing_always_enabled :
  assert property (valid_b |-> cand_en_b[0]);
`endif

endmodule
