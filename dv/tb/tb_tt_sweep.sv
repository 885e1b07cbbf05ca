module tb_tt_sweep (
    input  logic clk,
    output logic done,
    output int   errors
);

  import cmb_pkg::*;

  localparam int unsigned NH = 4;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned AW = addr_width(DEPTH);
  localparam int unsigned PW = WIDTH + 1;

  localparam cmb_cfg_t CFG = '{
      num_hist: NH,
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

  logic                         rst_n;
  logic                         sweep;
  logic          [   4:0]       target;
  logic                         target_go;
  logic          [AW-1:0]       lo;
  logic          [AW-1:0]       hi;
  logic          [NH-1:0]       block;
  logic          [NH-1:0]       sel;
  logic          [NH-1:0]       tt_start;
  logic          [AW-1:0]       tt_addr;
  logic          [AW-1:0]       tt_last;
  logic          [NH-1:0]       tt_stop;
  logic          [NH-1:0]       tt_idle;
  logic          [NH-1:0]       tt_done;
  logic          [NH-1:0]       tt_skip;
  logic          [NH-1:0]       tt_fail;
  cmb_fail_rec_t [NH-1:0]       tt_rec;
  logic                         active;
  logic          [   4:0]       macro;
  logic          [AW-1:0]       word;
  logic          [NH-1:0][15:0] passes;
  logic          [NH-1:0][ 7:0] skips;
  logic          [NH-1:0][ 7:0] fails;
  logic                         fail_evt;
  logic                         pass_evt;
  cmb_fail_rec_t                rec;
  logic          [   4:0]       rec_macro;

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
      .sel_o      (sel),
      .tt_start_o (tt_start),
      .tt_addr_o  (tt_addr),
      .tt_last_o  (tt_last),
      .tt_stop_o  (tt_stop),
      .tt_idle_i  (tt_idle),
      .tt_done_i  (tt_done),
      .tt_skip_i  (tt_skip),
      .tt_fail_i  (tt_fail),
      .tt_rec_i   (tt_rec),
      .active_o   (active),
      .macro_o    (macro),
      .word_o     (word),
      .passes_o   (passes),
      .skips_o    (skips),
      .fails_o    (fails),
      .fail_evt_o (fail_evt),
      .pass_evt_o (pass_evt),
      .rec_o      (rec),
      .rec_macro_o(rec_macro)
  );

  // collars with an idle engine
  for (genvar i = 0; i < NH; i++) begin : g_macro
    rd_req_t              mem_rd;
    mem_wr_req_t          mem_wr;
    logic        [PW-1:0] mem_rdata;

    /* verilator lint_off PINCONNECTEMPTY */
    cmb_collar_2p #(
        .CFG         (CFG),
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .eng_rd_req_t(rd_req_t),
        .eng_wr_req_t(eng_wr_req_t),
        .mem_rd_req_t(rd_req_t),
        .mem_wr_req_t(mem_wr_req_t)
    ) u_collar (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .mode_i     (sel[i] ? MODE_TRANSP : MODE_FUNC),
        .remap_i    ('0),
        .op_i       ('0),
        .cmp_mask_i ('0),
        .clr_i      (1'b0),
        .cap_load_i (1'b0),
        .eng_rd_i   ('0),
        .eng_rdata_o(),
        .eng_wr_i   ('0),
        .mem_rd_o   (mem_rd),
        .mem_rdata_i(mem_rdata),
        .mem_wr_o   (mem_wr),
        .rec_o      (),
        .cap_o      (),
        .fail_flag_o(),
        .fail_cnt_o (),
        .proto_err_o(),
        .tt_start_i (tt_start[i]),
        .tt_addr_i  (tt_addr),
        .tt_last_i  (tt_last),
        .tt_stop_i  (tt_stop[i]),
        .tt_in_word_o(),
        .tt_idle_o  (tt_idle[i]),
        .tt_done_o  (tt_done[i]),
        .tt_skip_o  (tt_skip[i]),
        .tt_fail_o  (tt_fail[i]),
        .tt_rec_o   (tt_rec[i])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always @(posedge clk) begin
      if (!rst_n && (mem_rd.re !== 1'b0 || mem_wr.we !== 1'b0)) begin
        fail($sformatf("macro %0d accessed in reset", i));
      end
    end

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
  end

  task automatic fail(string what);
    errors++;
    $error("sweep: %s", what);
  endtask

  logic [WIDTH-1:0] contents[NH][DEPTH];

  // macro of each pass end and of each word start, in order
  int pass_macros[$];
  int starts[$];
  int cycle;
  logic [AW-1:0] lo_seen = '0;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (pass_evt) pass_macros.push_back(int'(macro));
      for (int m = 0; m < int'(NH); m++) begin
        if (tt_start[m]) starts.push_back(m);
      end
      if ((tt_start & block) != '0) fail($sformatf("word started on blocked macros %b", tt_start));
      if (tt_start != '0 && !sweep) fail("word started with SWEEP clear");
      if (!$onehot0(sel)) fail("more than one collar in transparent mode");
      if (active && sel == '0 && lo == lo_seen && word != lo) begin
        fail($sformatf("word %0d shown between macros, expected the first word %0d", word, lo));
      end
      lo_seen = lo;
    end
  end

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic wait_passes(int n);
    int limit;
    limit = 0;
    while (pass_macros.size() < n && limit < 5000) begin
      cycles(1);
      limit++;
    end
    if (pass_macros.size() < n) fail($sformatf("only %0d of %0d passes", pass_macros.size(), n));
  endtask

  task automatic expect_order(string what, int expected[$]);
    string seen;
    seen = "";
    foreach (pass_macros[i]) seen = {seen, $sformatf(" %0d", pass_macros[i])};
    if (pass_macros.size() < expected.size()) begin
      fail($sformatf("%s: passes over%s", what, seen));
      return;
    end
    foreach (expected[i]) begin
      if (pass_macros[i] != expected[i]) begin
        fail($sformatf("%s: passes over%s", what, seen));
        return;
      end
    end
    $display("sweep: %s: passes over%s", what, seen);
  endtask

  task automatic check_contents();
    for (int m = 0; m < int'(NH); m++) begin
      for (int r = 0; r < int'(DEPTH); r++) begin
        logic [PW-1:0] value;
        case (m)
          0: value = g_macro[0].u_mem.peek(r);
          1: value = g_macro[1].u_mem.peek(r);
          2: value = g_macro[2].u_mem.peek(r);
          default: value = g_macro[3].u_mem.peek(r);
        endcase
        if (value[WIDTH-1:0] !== contents[m][r]) begin
          fail($sformatf(
               "macro %0d row %0d holds %h, expected %h", m, r, value[WIDTH-1:0], contents[m][r]));
        end
      end
    end
  endtask

  initial begin
    logic [PW-1:0] value;
    int counts_before[NH];
    errors    = 0;
    done      = 1'b0;
    cycle     = 0;
    rst_n     = 1'b1;
    sweep     = 1'b0;
    target    = '0;
    target_go = 1'b0;
    lo        = '0;
    hi        = AW'(DEPTH - 1);
    block     = '0;
    for (int m = 0; m < int'(NH); m++) begin
      for (int r = 0; r < int'(DEPTH); r++) begin
        value = PW'($urandom);
        value[WIDTH] = value[WIDTH-1];
        contents[m][r] = value[WIDTH-1:0];
        case (m)
          0: g_macro[0].u_mem.poke(r, value);
          1: g_macro[1].u_mem.poke(r, value);
          2: g_macro[2].u_mem.poke(r, value);
          default: g_macro[3].u_mem.poke(r, value);
        endcase
      end
    end

    // reset falls before the first clock edge because a reset that starts low
    // has no edge, and the collars would then drive their start state to the macros
    #1;
    rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    cycles(2);

    // index order, a blocked macro passed over, wrap
    block = 4'b0010;
    sweep = 1'b1;
    wait_passes(6);
    expect_order("macro 1 blocked", '{0, 2, 3, 0, 2, 3});

    // TARGET_GO in the middle of a pass over macro 0
    block = '0;
    while (!(sel[0] && word == AW'(3))) cycles(1);
    foreach (passes[m]) counts_before[m] = int'(passes[m]);
    pass_macros.delete();
    target    = 5'd2;
    target_go = 1'b1;
    cycles(1);
    target_go = 1'b0;
    wait_passes(3);
    expect_order("TARGET_GO to macro 2 during macro 0", '{2, 3, 0});
    if (int'(passes[0]) != counts_before[0] + 1) fail("interrupted pass of macro 0 was counted");

    // a target outside the history macros is ignored
    pass_macros.delete();
    target    = 5'd20;
    target_go = 1'b1;
    cycles(1);
    target_go = 1'b0;
    wait_passes(2);
    if (pass_macros[1] != (pass_macros[0] + 1) % int'(NH)) begin
      fail("TARGET_GO outside the history macros changed the order");
    end

    // the current macro is blocked in the middle of its pass
    while (!(sel[3] && word == AW'(2))) cycles(1);
    pass_macros.delete();
    block = 4'b1000;
    cycles(12);
    if (sel[3]) fail("blocked macro still in transparent mode");
    wait_passes(2);
    expect_order("macro 3 blocked during its pass", '{0, 1});
    block = '0;

    // a block that arrives after the pick, before the start, in either cycle
    for (int late = 0; late < 2; late++) begin
      while (!sel[1]) cycles(1);
      cycles(late);
      foreach (passes[m]) counts_before[m] = int'(passes[m]);
      pass_macros.delete();
      starts.delete();
      block = 4'b0010;
      wait_passes(2);
      expect_order($sformatf("macro 1 blocked %0d cycles after its pick", late), '{2, 3});
      if (starts.size() < 2 || starts[0] != 2) begin
        fail($sformatf("first start after the block on macro %0d, expected 2",
                       starts.size() ? starts[0] : -1));
      end
      if (int'(passes[1]) != counts_before[1]) fail("pass of macro 1 counted under its block");
      pass_macros.delete();
      block = '0;
      wait_passes(3);
      expect_order("macro 1 after its block", '{0, 1, 2});
    end

    // TARGET_GO after the pick, seen in either cycle before the start
    for (int late = 0; late < 2; late++) begin
      while (!sel[0]) cycles(1);
      while (sel[0]) cycles(1);
      cycles(late);
      foreach (passes[m]) counts_before[m] = int'(passes[m]);
      pass_macros.delete();
      starts.delete();
      target    = 5'd3;
      target_go = 1'b1;
      cycles(1);
      target_go = 1'b0;
      wait_passes(3);
      expect_order($sformatf("TARGET_GO to macro 3 %0d cycles after the pick of macro 1", late),
                   '{3, 0, 1});
      if (starts.size() < 2 || starts[0] != 3) begin
        fail($sformatf("first start after TARGET_GO on macro %0d, expected 3",
                       starts.size() ? starts[0] : -1));
      end
      if (int'(passes[1]) != counts_before[1] + 1) fail("dropped pick of macro 1 was counted");
    end

    // SWEEP cleared after the pick, before the start
    for (int late = 0; late < 2; late++) begin
      while (!sel[2]) cycles(1);
      cycles(late);
      starts.delete();
      sweep = 1'b0;
      cycles(6);
      if (active || sel != '0) fail("tester active after SWEEP was cleared before the start");
      if (starts.size() != 0) fail($sformatf("%0d starts after SWEEP was cleared", starts.size()));
      pass_macros.delete();
      sweep = 1'b1;
      wait_passes(2);
      expect_order($sformatf("sweep again after a clear %0d cycles after the pick", late), '{2, 3});
    end

    // a narrower range starts every pass at its first word
    lo = AW'(2);
    hi = AW'(5);
    pass_macros.delete();
    wait_passes(5);
    lo = '0;
    hi = AW'(DEPTH - 1);

    // clearing SWEEP stops at a word boundary
    sweep = 1'b0;
    cycles(20);
    if (active || sel != '0) fail("sweep still active");
    check_contents();
    $display("sweep: passes %0d %0d %0d %0d, %0d errors", passes[0], passes[1], passes[2],
             passes[3], errors);
    done = 1'b1;
  end

endmodule
