module tb;

  import cmb_pkg::*;

  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned RESULT_CYCLES = 64;

  logic clk;
  logic rst_n;
  logic run_start;
  logic [NM-1:0] run_mask;
  logic run_analyzed;
  cmb_fail_rec_t [NM-1:0] rec;
  logic run_done;
  logic run_aborted;
  cmb_remap_t [NM-1:0] remap;
  logic defect_we;
  logic [4:0] defect_macro;
  cmb_defect_t defect;
  cmb_defect_t [NM-1:0] defect_out;
  logic busy;
  cmb_ana_t [NM-1:0] ana;
  cmb_remap_t [NM-1:0] proposal;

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
      .pend_i         ('0),
      .defect_we_i    (defect_we),
      .defect_macro_i (defect_macro),
      .defect_i       (defect),
      .tt_pass_start_i(1'b0),
      .tt_macro_i     ('0),
      .tt_rec_i       ('0),
      .tt_pass_end_i  (1'b0),
      .defect_o       (defect_out),
      .busy_o         (busy),
      .ana_o          (ana),
      .ana_we_o       (),
      .proposal_o     (proposal)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int fd;
  int out;
  int errors;
  string first_error;
  longint unsigned cycles;
  longint unsigned max_cycles;
  int unsigned runs;
  int unsigned idle_at_done;
  int unsigned kept_ana;
  bit trace;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles <= 0;
    else cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST bira_maps FAIL: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  function automatic void fail(input string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("%0t ps: error: %s", $time, text);
  endfunction

  // maps of the current run
  int unsigned map_count;
  int unsigned map_id[8];
  int unsigned map_macro[8];
  int unsigned analyzed;

  task automatic read_run();
    logic [31:0] mask_word;
    int unsigned id;
    int unsigned macro;
    logic [31:0] remap_word;
    logic [42:0] defect_word;
    if ($fscanf(fd, "%d %h %d", map_count, mask_word, analyzed) != 3 || map_count > 8) begin
      fail("bad run line");
      return;
    end
    remap = '0;
    for (int unsigned i = 0; i < map_count; i++) begin
      string word;
      if ($fscanf(
              fd, "%s %d %d %h %h", word, id, macro, remap_word, defect_word
          ) != 5 || word != "map" || macro >= NM) begin
        fail("bad map line");
        return;
      end
      map_id[i] = id;
      map_macro[i] = macro;
      remap[macro] = remap_word;
      if (analyzed != 0) begin
        @(negedge clk);
        defect_we = 1'b1;
        defect_macro = 5'(macro);
        defect = defect_word;
      end
    end

    // start
    @(negedge clk);
    defect_we = 1'b0;
    defect = '0;
    run_start = 1'b1;
    run_mask = mask_word[NM-1:0];
    run_analyzed = analyzed != 0;
    if (trace) $display("%0t ps: run %0d start, mask %h", $time, runs, mask_word);
    @(negedge clk);
    run_start = 1'b0;
    run_mask = '0;
    run_analyzed = 1'b0;
    runs++;
    for (int unsigned i = 0; i < map_count; i++) begin
      if (analyzed != 0 && ana[map_macro[i]].verdict != VERDICT_NONE) kept_ana++;
    end
  endtask

  // one read op of the run: every macro of the run answers, the listed ones fail
  task automatic read_cycle(input logic [NM-1:0] mask);
    int unsigned row;
    int unsigned elem;
    int unsigned opi;
    int unsigned count;
    int unsigned macro;
    int unsigned multi;
    int unsigned col;
    cmb_fail_rec_t [NM-1:0] next;
    if ($fscanf(fd, "%d %d %d %d", row, elem, opi, count) != 4) begin
      fail("bad cyc line");
      return;
    end
    for (int unsigned m = 0; m < NM; m++) begin
      next[m] = '0;
      if (mask[m] && row < macro_depth(CFG, m)) begin
        next[m].valid = 1'b1;
        next[m].row   = ROW_W'(row);
        next[m].elem  = ELEM_W'(elem);
        next[m].opi   = OPI_W'(opi);
      end
    end
    for (int unsigned i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %d %d", macro, multi, col) != 3 || macro >= NM) begin
        fail("bad record");
        return;
      end
      next[macro].fail  = 1'b1;
      next[macro].multi = multi[0];
      next[macro].col   = COL_W'(col);
    end
    @(negedge clk);
    rec = next;
  endtask

  task automatic finish_run();
    int unsigned waited;
    @(negedge clk);
    rec = '0;
    run_done = 1'b1;
    run_aborted = 1'b0;
    if (analyzed != 0 && !busy) idle_at_done++;
    if (trace) $display("%0t ps: run %0d done", $time, runs - 1);
    @(negedge clk);
    run_done = 1'b0;
    waited   = 1;
    while (busy) begin
      if (waited > RESULT_CYCLES) begin
        fail($sformatf("busy still high %0d cycles after run_done (map %0d)", waited, map_id[0]));
        break;
      end
      @(negedge clk);
      waited++;
    end
    for (int unsigned i = 0; i < map_count; i++) begin
      int unsigned m;
      m = map_macro[i];
      if ($isunknown(ana[m]) || $isunknown(proposal[m]) || $isunknown(defect_out[m])) begin
        fail($sformatf("unknown result bits for map %0d", map_id[i]));
      end
      $fdisplay(out, "%s %0d %0d %h %h %h %0d", analyzed != 0 ? "res" : "keep", map_id[i], m,
                ana[m], proposal[m], defect_out[m], waited);
    end
  endtask

  task automatic run_commands();
    string command;
    int unsigned count;
    logic [NM-1:0] mask;
    mask = '0;
    forever begin
      if ($fscanf(fd, "%s", command) != 1) begin
        fail("stimulus has no end command");
        return;
      end
      case (command)
        "end":  return;
        "run": begin
          read_run();
          mask = '0;
          for (int unsigned i = 0; i < map_count; i++) mask[map_macro[i]] = 1'b1;
        end
        "cyc":  read_cycle(mask);
        "idle": begin
          if ($fscanf(fd, "%d", count) != 1) fail("bad idle line");
          @(negedge clk);
          rec = '0;
          if (count > 1) repeat (count - 1) @(negedge clk);
        end
        "done": finish_run();
        default: begin
          fail($sformatf("unknown command %s", command));
          return;
        end
      endcase
      if (errors > 20) return;
    end
  endtask

  initial begin
    string path;
    string out_path;
    rst_n = 1'b0;
    run_start = 1'b0;
    run_mask = '0;
    run_analyzed = 1'b0;
    rec = '0;
    run_done = 1'b0;
    run_aborted = 1'b0;
    remap = '0;
    defect_we = 1'b0;
    defect_macro = '0;
    defect = '0;
    errors = 0;
    runs = 0;
    idle_at_done = 0;
    kept_ana = 0;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd50_000_000;
    if (!$value$plusargs("stim=%s", path)) path = "";
    if (!$value$plusargs("out=%s", out_path)) out_path = "";
    fd  = (path == "") ? 0 : $fopen(path, "r");
    out = (out_path == "") ? 0 : $fopen(out_path, "w");
    if (fd == 0 || out == 0) begin
      $error("cannot open the stimulus or the result file (+stim=, +out=)");
      $display("TEST bira_maps FAIL: no stimulus or result file");
      $finish;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (busy) fail("busy after reset");
    run_commands();

    $fdisplay(out, "runs %0d idle_at_done %0d kept_ana %0d cycles %0d", runs, idle_at_done,
              kept_ana, cycles);
    $fclose(out);
    if (errors == 0) begin
      $display("TEST bira_maps PASS");
    end else begin
      $error("%0d errors, first: %s", errors, first_error);
      $display("TEST bira_maps FAIL: %s", first_error);
    end
    $finish;
  end

endmodule
