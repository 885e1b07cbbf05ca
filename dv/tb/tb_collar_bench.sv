module tb_collar_bench #(
    parameter bit ONE_PORT = 1'b0,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    parameter int unsigned RANDOM_CYCLES = 3000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import cmb_pkg::*;

  localparam int unsigned AW = addr_width(DEPTH);
  localparam int unsigned PW = WIDTH + 1;
  localparam int unsigned RING = 16;
  localparam int unsigned MARCH_ROWS = 32;
  localparam int unsigned STUCK_COL = WIDTH / 2;

  typedef logic [PW-1:0] pword_t;
  typedef logic [WIDTH-1:0] lword_t;

  typedef enum logic [1:0] {
    RD_NONE,
    RD_EXACT,
    RD_ZERO
  } rd_check_e;

  typedef struct {
    bit            set;
    cmb_fail_rec_t rec;
    bit            phys;
    pword_t        expected;
    pword_t        read;
  } exp_rec_t;

  // stimulus knobs of the random generator, in percent
  typedef struct {
    int op;
    int write;
    int phys;
    int out_of_range;
    int eng_rd;
    int eng_wr;
    int same_row;
    int remap_row;
    int clr;
    int mode_switch;
    int remap_change;
    cmb_mode_e mode;
  } knobs_t;

  // DUT inputs and outputs
  logic                           rst_n;
  cmb_mode_e                      mode;
  cmb_remap_t                     remap;
  cmb_op_t                        op;
  logic          [MAX_PWIDTH-1:0] cmp_mask;
  logic                           clr;
  logic                           cap_load;
  logic                           eng_re;
  logic          [        AW-1:0] eng_raddr;
  logic                           eng_we;
  logic          [        AW-1:0] eng_waddr;
  lword_t                         eng_wdata;
  lword_t                         eng_rdata;
  logic                           mem_re;
  logic          [        AW-1:0] mem_raddr;
  logic                           mem_we;
  logic          [        AW-1:0] mem_waddr;
  pword_t                         mem_wdata;
  pword_t                         mem_rdata;
  cmb_fail_rec_t                  rec;
  cmb_cap_data_t                  cap;
  logic                           fail_flag;
  logic          [FAIL_CNT_W-1:0] fail_cnt;
  logic                           proto_err;
  logic                           tt_busy;

  if (ONE_PORT) begin : g_dut
    typedef struct packed {
      logic             cs;
      logic             we;
      logic [AW-1:0]    addr;
      logic [WIDTH-1:0] data;
    } eng_req_t;
    typedef struct packed {
      logic           cs;
      logic           we;
      logic [AW-1:0]  addr;
      logic [WIDTH:0] data;
    } mem_req_t;

    eng_req_t eng_req;
    mem_req_t mem_req;

    assign eng_req = '{
            cs: eng_re || eng_we,
            we: eng_we,
            addr: eng_we ? eng_waddr : eng_raddr,
            data: eng_wdata
        };

    cmb_collar_1p #(
        .DEPTH    (DEPTH),
        .WIDTH    (WIDTH),
        .eng_req_t(eng_req_t),
        .mem_req_t(mem_req_t)
    ) dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .mode_i     (mode),
        .remap_i    (remap),
        .op_i       (op),
        .cmp_mask_i (cmp_mask),
        .clr_i      (clr),
        .cap_load_i (cap_load),
        .eng_i      (eng_req),
        .eng_rdata_o(eng_rdata),
        .mem_o      (mem_req),
        .mem_rdata_i(mem_rdata),
        .rec_o      (rec),
        .cap_o      (cap),
        .fail_flag_o(fail_flag),
        .fail_cnt_o (fail_cnt),
        .proto_err_o(proto_err)
    );

    tb_collar_mem1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_mem (
        .clk_i  (clk),
        .cs_i   (mem_req.cs),
        .we_i   (mem_req.we),
        .addr_i (mem_req.addr),
        .wdata_i(mem_req.data),
        .rdata_o(mem_rdata)
    );

    assign tt_busy   = 1'b0;
    assign mem_re    = mem_req.cs && !mem_req.we;
    assign mem_we    = mem_req.cs && mem_req.we;
    assign mem_raddr = mem_req.addr;
    assign mem_waddr = mem_req.addr;
    assign mem_wdata = mem_req.data;
  end else begin : g_dut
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

    rd_req_t       eng_rd_req;
    eng_wr_req_t   eng_wr_req;
    rd_req_t       mem_rd_req;
    mem_wr_req_t   mem_wr_req;
    logic          tt_idle;
    logic          tt_done;
    logic          tt_skip;
    logic          tt_fail;
    cmb_fail_rec_t tt_rec;

    assign eng_rd_req = '{re: eng_re, addr: eng_raddr};
    assign eng_wr_req = '{we: eng_we, addr: eng_waddr, data: eng_wdata};

    cmb_collar_2p #(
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
        .op_i       (op),
        .cmp_mask_i (cmp_mask),
        .clr_i      (clr),
        .cap_load_i (cap_load),
        .eng_rd_i   (eng_rd_req),
        .eng_rdata_o(eng_rdata),
        .eng_wr_i   (eng_wr_req),
        .mem_rd_o   (mem_rd_req),
        .mem_rdata_i(mem_rdata),
        .mem_wr_o   (mem_wr_req),
        .rec_o      (rec),
        .cap_o      (cap),
        .fail_flag_o(fail_flag),
        .fail_cnt_o (fail_cnt),
        .proto_err_o(proto_err),
        .tt_start_i (1'b0),
        .tt_addr_i  ('0),
        .tt_last_i  ('0),
        .tt_stop_i  (1'b0),
        .tt_in_word_o(),
        .tt_idle_o  (tt_idle),
        .tt_done_o  (tt_done),
        .tt_skip_o  (tt_skip),
        .tt_fail_o  (tt_fail),
        .tt_rec_o   (tt_rec)
    );

    // word engine tied off, it must stay idle in transparent mode
    assign tt_busy = !tt_idle || tt_done || tt_skip || tt_fail || tt_rec.valid;

    tb_collar_mem2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_mem (
        .clk_i  (clk),
        .re_i   (mem_rd_req.re),
        .raddr_i(mem_rd_req.addr),
        .rdata_o(mem_rdata),
        .we_i   (mem_wr_req.we),
        .waddr_i(mem_wr_req.addr),
        .wdata_i(mem_wr_req.data)
    );

    assign mem_re    = mem_rd_req.re;
    assign mem_raddr = mem_rd_req.addr;
    assign mem_we    = mem_wr_req.we;
    assign mem_waddr = mem_wr_req.addr;
    assign mem_wdata = mem_wr_req.data;
  end

  // stimulus of the next cycle, applied at the falling edge
  logic                           nx_rst_n;
  cmb_mode_e                      nx_mode;
  cmb_remap_t                     nx_remap;
  cmb_op_t                        nx_op;
  logic          [MAX_PWIDTH-1:0] nx_cmp_mask;
  logic                           nx_clr;
  logic                           nx_cap_load;
  logic                           nx_eng_re;
  logic          [        AW-1:0] nx_eng_raddr;
  logic                           nx_eng_we;
  logic          [        AW-1:0] nx_eng_waddr;
  lword_t                         nx_eng_wdata;
  bit                             auto_cap;

  // reference model
  pword_t                         ref_rows             [DEPTH];
  pword_t                         ref_spare            [    2];
  bit                             spare_known          [    2];
  bit                             stuck_on             [    2];
  int                             stuck_bit            [    2];
  logic                           stuck_value          [    2];
  bit                             spare_written        [    2];
  bit                             spare_written_prev   [    2];
  cmb_remap_t                     remap_prev;

  int                             cyc;
  cmb_op_t                        op_prev;
  exp_rec_t                       rec_ring             [ RING];
  exp_rec_t                       rec_seen             [ RING];
  rd_check_e                      rd_kind              [ RING];
  lword_t                         rd_ring              [ RING];
  bit                             proto_ring           [ RING];
  cmb_cap_data_t                  exp_cap;
  int                             exp_cnt;
  bit                             exp_flag;

  // coverage
  int                             cov_func_rd;
  int                             cov_func_wr;
  int                             cov_same_row;
  int                             cov_same_row_spare;
  int                             cov_remap_rd;
  int                             cov_remap_wr;
  int                             cov_col              [ PW+1];
  int                             cov_drop_march;
  int                             cov_drop_fenced;
  int                             cov_bg_pol           [    2] [4][2];
  int                             cov_spare_rd;
  int                             cov_spare_wr;
  int                             cov_log_spare_rd;
  int                             cov_past_depth;
  int                             cov_pass;
  int                             cov_fail;
  int                             cov_multi;
  int                             cov_masked;
  int                             cov_col_shifted_fail;
  int                             cov_cap;
  int                             cov_saturated;
  int                             cov_clr;
  int                             cov_stuck_fail;
  int                             cov_reset_mid;
  int                             cov_next_eng;
  int                             cov_next_transp;
  int                             cov_next_march;
  int                             cov_next_phys;
  int                             cov_next_stuck;
  int                             cov_remap_pending;

  // independent reference calculations

  function automatic logic bit_of(cmb_bg_e bg, logic pol, int row, int col);
    logic value;
    unique case (bg)
      BG_SOLID:   value = 1'b0;
      BG_CHECKER: value = 1'((row + col) % 2);
      BG_ROW:     value = 1'(row % 2);
      BG_COL:     value = 1'(col % 2);
    endcase
    return value ^ pol;
  endfunction

  function automatic pword_t word_of(cmb_bg_e bg, logic pol, int row);
    /* verilator no_inline_task */
    pword_t word;
    for (int j = 0; j < PW; j++) begin
      word[j] = bit_of(bg, pol, row, j);
    end
    return word;
  endfunction

  // logical bit j sits in column j below the replaced column and in j+1 from it on;
  // the replaced column holds a copy of logical bit c and the spare column of
  // an unrepaired word holds a copy of the top bit
  function automatic pword_t to_phys(lword_t word, cmb_remap_t map);
    /* verilator no_inline_task */
    pword_t phys;
    int c;
    c = map.col_valid ? int'(map.col) : PW;
    for (int p = 0; p < PW; p++) begin
      if (p < c) begin
        phys[p] = (p == WIDTH) ? word[WIDTH-1] : word[p];
      end else if (p == c) begin
        phys[p] = (c == WIDTH) ? word[WIDTH-1] : word[c];
      end else begin
        phys[p] = word[p-1];
      end
    end
    return phys;
  endfunction

  function automatic lword_t to_logical(pword_t phys, cmb_remap_t map);
    /* verilator no_inline_task */
    lword_t word;
    for (int j = 0; j < WIDTH; j++) begin
      word[j] = (map.col_valid && j >= int'(map.col)) ? phys[j+1] : phys[j];
    end
    return word;
  endfunction

  function automatic int spare_of(int row, cmb_remap_t map);
    if (map.row0_valid && int'(map.row0) == row) return 0;
    if (map.row1_valid && int'(map.row1) == row) return 1;
    return -1;
  endfunction

  function automatic bit in_range(cmb_op_t o);
    return o.phys ? (int'(o.addr) < DEPTH + 2) : (int'(o.addr) < DEPTH);
  endfunction

  function automatic bit owns(cmb_mode_e m);
    return (m == MODE_FUNC) || (m == MODE_TRANSP);
  endfunction

  task automatic store_spare(int k, pword_t word);
    ref_spare[k] = word;
    if (stuck_on[k]) begin
      ref_spare[k][stuck_bit[k]] = stuck_value[k];
    end
    spare_known[k] = 1'b1;
    spare_written[k] = 1'b1;
  endtask

  task automatic write_logical(int row, lword_t word);
    pword_t phys;
    int k;
    phys = to_phys(word, remap);
    ref_rows[row] = phys;
    k = spare_of(row, remap);
    if (k >= 0) begin
      store_spare(k, phys);
    end
  endtask

  function automatic bit view_known(int row);
    int k;
    k = spare_of(row, remap);
    return (k < 0) || spare_known[k];
  endfunction

  function automatic lword_t view(int row);
    int k;
    k = spare_of(row, remap);
    return to_logical((k >= 0) ? ref_spare[k] : ref_rows[row], remap);
  endfunction

  function automatic pword_t random_word();
    /* verilator no_inline_task */
    pword_t word;
    for (int b = 0; b < PW; b++) begin
      word[b] = 1'($urandom);
    end
    return word;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic cmb_remap_t random_remap();
    cmb_remap_t map;
    int r0;
    int r1;
    map = '0;
    r0  = $urandom_range(DEPTH - 1);
    r1  = $urandom_range(DEPTH - 1);
    if (r1 == r0) begin
      r1 = (r0 + 1) % DEPTH;
    end
    map.row0_valid = chance(70);
    map.row0 = FUSE_ROW_W'(r0);
    map.row1_valid = chance(70) && (DEPTH > 1);
    map.row1 = FUSE_ROW_W'(r1);
    map.col_valid = chance(70);
    map.col = COL_W'($urandom_range(WIDTH));
    return map;
  endfunction

  // read of test op o as the reference sees it, and its record
  task automatic expect_record(cmb_op_t o, int at);
    exp_rec_t e;
    pword_t word;
    pword_t expected;
    int row;
    int k;
    int lowest;
    int count;
    bit masked;
    row = int'(o.addr);
    if (o.phys) begin
      if (row < DEPTH) begin
        word = ref_rows[row];
      end else begin
        k = row - DEPTH;
        if (!spare_known[k]) $error("tb: physical read of unwritten spare row %0d", k);
        word = ref_spare[k];
        cov_spare_rd++;
        if (spare_written_prev[k]) begin
          cov_next_phys++;
          if (stuck_on[k]) cov_next_stuck++;
        end
      end
    end else begin
      if (!view_known(row)) $error("tb: logical read of unwritten spare row, row %0d", row);
      k = spare_of(row, remap);
      if (k >= 0) begin
        cov_log_spare_rd++;
        if (spare_written_prev[k]) begin
          cov_next_march++;
          if (stuck_on[k]) cov_next_stuck++;
        end
      end
      word = {1'b0, view(row)};
    end
    expected = word_of(o.bg, o.pol, row);
    if (!o.phys) expected[WIDTH] = 1'b0;

    lowest = -1;
    count  = 0;
    masked = 1'b0;
    for (int j = 0; j < PW; j++) begin
      if (!o.phys && j == WIDTH) continue;
      if (word[j] !== expected[j]) begin
        if (cmp_mask[j]) begin
          masked = 1'b1;
        end else begin
          count++;
          if (lowest < 0) lowest = j;
        end
      end
    end

    e.set       = 1'b1;
    e.phys      = o.phys;
    e.expected  = expected;
    e.read      = word;
    e.rec       = '0;
    e.rec.valid = 1'b1;
    e.rec.fail  = count > 0;
    e.rec.multi = count > 1;
    e.rec.row   = o.addr;
    e.rec.elem  = o.elem;
    e.rec.opi   = o.opi;
    if (count > 0) begin
      e.rec.col = COL_W'(lowest);
      if (!o.phys && remap.col_valid && int'(remap.col) <= lowest) begin
        e.rec.col = COL_W'(lowest + 1);
        cov_col_shifted_fail++;
      end
    end
    if (masked && count == 0) cov_masked++;
    cov_bg_pol[o.phys][o.bg][o.pol]++;
    rec_ring[at%RING] = e;
  endtask

  // model of one cycle, from the stimulus just applied
  task automatic model_cycle();
    bit eng;
    bit test_valid;
    int slot;
    int row;
    eng = owns(mode);
    slot = (cyc + 1) % RING;
    for (int s = 0; s < 2; s++) begin
      spare_written_prev[s] = spare_written[s];
      spare_written[s] = 1'b0;
    end
    if (remap != remap_prev && (spare_written_prev[0] || spare_written_prev[1])) begin
      cov_remap_pending++;
    end
    remap_prev = remap;
    rd_kind[slot] = RD_NONE;
    proto_ring[slot] = 1'b0;
    test_valid = !eng && op_prev.valid && in_range(op_prev);

    // reads first, so that a write in the same cycle is not seen
    if (eng) begin
      if (eng_re) begin
        row = int'(eng_raddr);
        cov_func_rd++;
        if (spare_of(row, remap) >= 0) begin
          cov_remap_rd++;
          if (spare_written_prev[spare_of(row, remap)]) begin
            if (mode == MODE_TRANSP) cov_next_transp++;
            else cov_next_eng++;
            if (stuck_on[spare_of(row, remap)]) cov_next_stuck++;
          end
        end
        if (remap.col_valid) cov_col[int'(remap.col)]++;
        else cov_col[PW]++;
        if (eng_we && eng_waddr == eng_raddr) begin
          cov_same_row++;
          if (spare_of(row, remap) >= 0) cov_same_row_spare++;
        end
        if (view_known(row)) begin
          rd_kind[slot] = RD_EXACT;
          rd_ring[slot] = view(row);
        end
      end
    end else begin
      rd_kind[slot] = RD_ZERO;
      proto_ring[slot] = eng_re || eng_we;
      if (eng_re || eng_we) begin
        if (mode == MODE_FENCED) cov_drop_fenced++;
        else cov_drop_march++;
      end
    end
    if (op_prev.valid && !in_range(op_prev)) cov_past_depth++;
    if (test_valid && !op_prev.write) begin
      expect_record(op_prev, cyc + 4);
    end

    // writes
    if (eng && eng_we) begin
      cov_func_wr++;
      if (spare_of(int'(eng_waddr), remap) >= 0) cov_remap_wr++;
      write_logical(int'(eng_waddr), eng_wdata);
    end
    if (test_valid && op_prev.write) begin
      row = int'(op_prev.addr);
      if (!op_prev.phys) begin
        write_logical(row, lword_t'(word_of(op_prev.bg, op_prev.pol, row)));
      end else if (row < DEPTH) begin
        ref_rows[row] = word_of(op_prev.bg, op_prev.pol, row);
      end else begin
        store_spare(row - DEPTH, word_of(op_prev.bg, op_prev.pol, row));
        cov_spare_wr++;
      end
    end

    // capture and count take effect at the end of this cycle
    if (cap_load) begin
      exp_rec_t seen;
      seen = rec_seen[(cyc+RING-CAP_LAT)%RING];
      exp_cap.expected = MAX_PWIDTH'(seen.expected);
      exp_cap.read = MAX_PWIDTH'(seen.read);
      cov_cap++;
    end
    if (clr) begin
      if (exp_cnt != 0) cov_clr++;
      exp_cnt  = 0;
      exp_flag = 1'b0;
    end else if (rec_seen[cyc%RING].set && rec_seen[cyc%RING].rec.fail) begin
      exp_flag = 1'b1;
      if (exp_cnt == 255) cov_saturated++;
      else exp_cnt++;
    end

    op_prev = op;
  endtask

  task automatic reset_model();
    for (int i = 0; i < RING; i++) begin
      rec_ring[i] = '{default: '0};
      rec_seen[i] = '{default: '0};
      rd_kind[i] = RD_NONE;
      proto_ring[i] = 1'b0;
    end
    op_prev  = '0;
    for (int s = 0; s < 2; s++) begin
      spare_written[s] = 1'b0;
      spare_written_prev[s] = 1'b0;
    end
    exp_cap  = '0;
    exp_cnt  = 0;
    exp_flag = 1'b0;
  endtask

  task automatic fail(string what);
    errors++;
    if (errors < 20) begin
      $error("tb %0dx%0d %s cycle %0d: %s", DEPTH, WIDTH, ONE_PORT ? "1p" : "2p", cyc, what);
    end
  endtask

  // registered outputs of this cycle
  task automatic check_outputs();
    int slot;
    exp_rec_t e;
    slot = cyc % RING;
    if (!rst_n) begin
      if (eng_rdata !== '0) fail("read data not zero in reset");
      if (mem_re !== 1'b0 || mem_we !== 1'b0) fail("macro access in reset");
      if (rec.valid !== 1'b0 || rec.fail !== 1'b0) fail("record in reset");
      if (fail_flag !== 1'b0 || fail_cnt !== '0) fail("fail count in reset");
      if (proto_err !== 1'b0) fail("protocol error in reset");
      if (cap !== '0) fail("capture in reset");
      return;
    end

    unique case (rd_kind[slot])
      RD_EXACT:
      if (eng_rdata !== rd_ring[slot])
        fail($sformatf("read data %h, expected %h", eng_rdata, rd_ring[slot]));
      RD_ZERO: if (eng_rdata !== '0) fail($sformatf("dropped read returned %h", eng_rdata));
      default: ;
    endcase
    rd_kind[slot] = RD_NONE;
    if (proto_err !== proto_ring[slot])
      fail($sformatf("proto_err %b, expected %b", proto_err, proto_ring[slot]));
    if (tt_busy !== 1'b0) fail("transparent word engine active without a start");

    e = rec_ring[slot];
    if (e.set) begin
      if (rec !== e.rec) begin
        fail($sformatf(
             "record v%b f%b m%b row %0d col %0d elem %0d opi %0d, expected v%b f%b m%b row %0d col %0d elem %0d opi %0d",
             rec.valid,
             rec.fail,
             rec.multi,
             rec.row,
             rec.col,
             rec.elem,
             rec.opi,
             e.rec.valid,
             e.rec.fail,
             e.rec.multi,
             e.rec.row,
             e.rec.col,
             e.rec.elem,
             e.rec.opi
             ));
      end
      if (e.rec.fail) cov_fail++;
      else cov_pass++;
      if (e.rec.multi) cov_multi++;
    end else if (rec.valid !== 1'b0 || rec.fail !== 1'b0) begin
      fail("unexpected record");
    end
    rec_seen[slot] = e;
    rec_ring[slot] = '{default: '0};

    if (fail_cnt !== FAIL_CNT_W'(exp_cnt))
      fail($sformatf("fail count %0d, expected %0d", fail_cnt, exp_cnt));
    if (fail_flag !== exp_flag) fail($sformatf("fail flag %b, expected %b", fail_flag, exp_flag));
    if (cap !== exp_cap)
      fail($sformatf(
           "capture %h/%h, expected %h/%h", cap.expected, cap.read, exp_cap.expected, exp_cap.read
           ));
  endtask

  // macro side, combinational from this cycle's inputs
  task automatic check_ports();
    bit test_rd;
    bit test_wr;
    bit spare;
    pword_t data;
    if (!rst_n) return;
    if (owns(mode)) begin
      if (mem_re !== eng_re || mem_we !== eng_we) fail("macro enables differ from the engine's");
      if (eng_re && mem_raddr !== eng_raddr) fail("macro read row differs from the engine's");
      if (eng_we && mem_waddr !== eng_waddr) fail("macro write row differs from the engine's");
      if (eng_we && mem_wdata !== to_phys(eng_wdata, remap)) begin
        fail($sformatf("macro write data %h, expected %h", mem_wdata, to_phys(eng_wdata, remap)));
      end
    end else begin
      spare   = op_prev.phys && int'(op_prev.addr) >= DEPTH;
      test_rd = op_prev.valid && in_range(op_prev) && !op_prev.write && !spare;
      test_wr = op_prev.valid && in_range(op_prev) && op_prev.write && !spare;
      if (mem_re !== test_rd || mem_we !== test_wr) begin
        fail($sformatf(
             "macro enables r%b w%b outside functional mode, expected r%b w%b",
             mem_re,
             mem_we,
             test_rd,
             test_wr
             ));
      end
      if (test_rd && int'(mem_raddr) != int'(op_prev.addr))
        fail("macro read row differs from the op's");
      if (test_wr && int'(mem_waddr) != int'(op_prev.addr))
        fail("macro write row differs from the op's");
      data = word_of(op_prev.bg, op_prev.pol, int'(op_prev.addr));
      if (!op_prev.phys) data = to_phys(data[WIDTH-1:0], remap);
      if (test_wr && mem_wdata !== data)
        fail($sformatf("macro test write data %h, expected %h", mem_wdata, data));
    end
  endtask

  // every cycle: check, apply the stimulus, then model it
  always @(negedge clk) begin
    check_outputs();
    if (auto_cap) begin
      nx_cap_load = rec_seen[(cyc+RING-CAP_LAT)%RING].set && rec_seen[(cyc+RING-CAP_LAT)%RING].rec.fail && chance(
          40);
    end
    rst_n     = nx_rst_n;
    mode      = nx_mode;
    remap     = nx_remap;
    op        = nx_op;
    cmp_mask  = nx_cmp_mask;
    clr       = nx_clr;
    cap_load  = nx_cap_load;
    eng_re    = nx_eng_re;
    eng_raddr = nx_eng_raddr;
    eng_we    = nx_eng_we;
    eng_waddr = nx_eng_waddr;
    eng_wdata = nx_eng_wdata;
    #1;
    check_ports();
    if (rst_n) begin
      model_cycle();
    end else begin
      reset_model();
    end
    cyc++;
  end

  // the sequence sets the stimulus for the next falling edge
  task automatic step();
    @(negedge clk);
    #2;
  endtask

  task automatic idle_inputs();
    nx_op       = '0;
    nx_clr      = 1'b0;
    nx_cap_load = 1'b0;
    nx_eng_re   = 1'b0;
    nx_eng_we   = 1'b0;
  endtask

  task automatic idle(int cycles);
    idle_inputs();
    repeat (cycles) step();
  endtask

  function automatic cmb_op_t make_op(bit write, bit phys, int row, cmb_bg_e bg, logic pol);
    cmb_op_t o;
    o.valid = 1'b1;
    o.write = write;
    o.pol   = pol;
    o.bg    = bg;
    o.phys  = phys;
    o.addr  = ROW_W'(row);
    o.elem  = ELEM_W'($urandom);
    o.opi   = OPI_W'($urandom);
    return o;
  endfunction

  function automatic int pick_row(int percent_remap);
    if (chance(percent_remap)) begin
      if (nx_remap.row0_valid && chance(50)) return int'(nx_remap.row0);
      if (nx_remap.row1_valid) return int'(nx_remap.row1);
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  // one cycle of random stimulus
  task automatic random_cycle(knobs_t k);
    int row;
    idle_inputs();
    if (chance(k.mode_switch)) begin
      nx_mode = cmb_mode_e'($urandom_range(3));
    end else begin
      nx_mode = k.mode;
    end
    if (chance(k.remap_change)) nx_remap = random_remap();
    if (chance(k.op)) begin
      if (chance(k.phys)) begin
        row   = chance(20) ? DEPTH + int'($urandom_range(1)) : $urandom_range(DEPTH - 1);
        nx_op = make_op(chance(k.write), 1'b1, row, cmb_bg_e'($urandom_range(3)), 1'($urandom));
      end else begin
        row   = pick_row(k.remap_row);
        nx_op = make_op(chance(k.write), 1'b0, row, cmb_bg_e'($urandom_range(3)), 1'($urandom));
      end
      if (chance(k.out_of_range)) begin
        row = (nx_op.phys ? DEPTH + 2 : DEPTH) +
            (chance(50) ? 0 : $urandom_range((1 << ROW_W) - DEPTH - 3));
        nx_op.addr = ROW_W'(row);
      end
    end
    nx_eng_re    = chance(k.eng_rd);
    nx_eng_raddr = AW'(pick_row(k.remap_row));
    nx_eng_we    = chance(k.eng_wr);
    nx_eng_waddr = chance(k.same_row) ? nx_eng_raddr : AW'(pick_row(k.remap_row));
    nx_eng_wdata = lword_t'(random_word());
    if (ONE_PORT && nx_eng_re && nx_eng_we) begin
      if (chance(50)) nx_eng_re = 1'b0;
      else nx_eng_we = 1'b0;
    end
    nx_clr = chance(k.clr);
    step();
  endtask

  function automatic knobs_t quiet_knobs(cmb_mode_e m);
    knobs_t k;
    k = '{mode: m, default: 0};
    return k;
  endfunction

  // physical writes of every row and both spare rows
  task automatic fill_all(cmb_bg_e bg, logic pol);
    idle_inputs();
    nx_mode = MODE_MARCH;
    for (int r = 0; r < DEPTH + 2; r++) begin
      nx_op = make_op(1'b1, 1'b1, r, bg, pol);
      step();
    end
    idle(2);
  endtask

  // a March-like pass in logical space: write the background, read it back
  task automatic march_pass(cmb_bg_e bg, logic pol, bit phys);
    int first;
    int rows;
    rows  = phys ? DEPTH + 2 : DEPTH;
    first = (DEPTH > MARCH_ROWS) ? DEPTH - MARCH_ROWS : 0;
    idle_inputs();
    nx_mode = MODE_MARCH;
    for (int r = first; r < rows; r++) begin
      nx_op = make_op(1'b1, phys, r, bg, pol);
      step();
    end
    for (int r = first; r < rows; r++) begin
      nx_op = make_op(1'b0, phys, r, bg, pol);
      step();
    end
    for (int r = first; r < rows; r++) begin
      nx_op = make_op(1'b0, phys, r, bg, !pol);
      step();
    end
    idle(8);
  endtask

  // a read whose only differences are masked passes
  task automatic masked_pass_test();
    idle_inputs();
    nx_mode = MODE_MARCH;
    idle(8);
    nx_cmp_mask = '0;
    for (int b = 1; b < PW; b += 2) nx_cmp_mask[b] = 1'b1;
    idle(2);
    for (int phys = 0; phys < 2; phys++) begin
      nx_op = make_op(1'b1, 1'(phys), 2, BG_SOLID, 1'b0);
      step();
      nx_op = make_op(1'b0, 1'(phys), 2, BG_COL, 1'b0);
      step();
      nx_op = make_op(1'b0, 1'(phys), 2, BG_CHECKER, 1'b0);
      step();
    end
    idle(8);
  endtask

  // stuck bit in a spare row, held by force on the storage
  task automatic stuck_spare_test();
    int fails_before;
    fails_before = cov_fail;
    idle_inputs();
    nx_mode = MODE_MARCH;
    idle(8);
    stuck_on[0]    = 1'b1;
    stuck_bit[0]   = 0;
    stuck_value[0] = 1'b1;
    stuck_on[1]    = 1'b1;
    stuck_bit[1]   = WIDTH;
    stuck_value[1] = 1'b0;
    force g_dut.dut.u_spare.rows_q[0][0] = 1'b1;
    force g_dut.dut.u_spare.rows_q[1][WIDTH] = 1'b0;
    ref_spare[0][0] = 1'b1;
    ref_spare[1][WIDTH] = 1'b0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int r = DEPTH; r < DEPTH + 2; r++) begin
        nx_op = make_op(1'b1, 1'b1, r, BG_SOLID, 1'(pol));
        step();
        nx_op = make_op(1'b0, 1'b1, r, BG_SOLID, 1'(pol));
        step();
      end
    end

    // logical view of a stuck spare row through the remap
    nx_remap = '0;
    nx_remap.row0_valid = 1'b1;
    nx_remap.row0 = FUSE_ROW_W'(DEPTH - 1);
    idle(2);
    nx_mode = MODE_MARCH;
    nx_op   = make_op(1'b1, 1'b0, DEPTH - 1, BG_SOLID, 1'b0);
    step();
    nx_op = make_op(1'b0, 1'b0, DEPTH - 1, BG_SOLID, 1'b0);
    step();
    idle(8);
    cov_stuck_fail = cov_fail - fails_before;

    release g_dut.dut.u_spare.rows_q[0][0];
    release g_dut.dut.u_spare.rows_q[1][WIDTH];
    stuck_on[0] = 1'b0;
    stuck_on[1] = 1'b0;
    idle(2);
  endtask

  // one engine cycle; a one-port macro takes either the read or the write
  task automatic eng_cycle(bit re, int raddr, bit we, int waddr);
    idle_inputs();
    nx_eng_re    = re;
    nx_eng_raddr = AW'(raddr);
    nx_eng_we    = we;
    nx_eng_waddr = AW'(waddr);
    nx_eng_wdata = lword_t'(random_word());
    if (ONE_PORT && re && we) $error("tb: read and write in one cycle on a one-port collar");
    step();
  endtask

  task automatic eng_write_bit(int row, int bit_index, logic value);
    idle_inputs();
    nx_eng_we    = 1'b1;
    nx_eng_waddr = AW'(row);
    nx_eng_wdata = lword_t'(random_word());
    nx_eng_wdata[bit_index] = value;
    step();
  endtask

  task automatic test_op(bit write, bit phys, int row, cmb_bg_e bg, logic pol);
    idle_inputs();
    nx_op = make_op(write, phys, row, bg, pol);
    step();
  endtask

  // random engine traffic on the two remapped rows, every cycle
  task automatic spare_traffic(int rows[2], int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (ONE_PORT) begin
        if (chance(50)) eng_cycle(1'b1, rows[$urandom_range(1)], 1'b0, 0);
        else eng_cycle(1'b0, 0, 1'b1, rows[$urandom_range(1)]);
      end else begin
        eng_cycle(chance(80), rows[$urandom_range(1)], chance(80), rows[$urandom_range(1)]);
      end
    end
  endtask

  // spare row reads in the cycle after a write of the same spare row
  task automatic spare_next_cycle_test();
    int         rows     [2];
    cmb_remap_t map;
    cmb_remap_t swapped;
    logic       stuck_level;

    rows[0] = DEPTH - 2;
    rows[1] = 1;
    map = '0;
    map.row0_valid = 1'b1;
    map.row0 = FUSE_ROW_W'(rows[0]);
    map.row1_valid = 1'b1;
    map.row1 = FUSE_ROW_W'(rows[1]);
    map.col_valid = 1'b1;
    map.col = COL_W'($urandom_range(WIDTH));
    idle_inputs();
    nx_mode  = MODE_FUNC;
    nx_remap = map;
    idle(2);

    // write, then read in the next cycle
    for (int k = 0; k < 2; k++) begin
      eng_cycle(1'b0, 0, 1'b1, rows[k]);
      eng_cycle(1'b1, rows[k], 1'b0, 0);
    end
    eng_cycle(1'b0, 0, 1'b1, rows[0]);
    eng_cycle(1'b0, 0, 1'b1, rows[1]);
    eng_cycle(1'b1, rows[0], 1'b0, 0);
    eng_cycle(1'b1, rows[1], 1'b0, 0);
    eng_cycle(1'b0, 0, 1'b1, rows[0]);
    eng_cycle(1'b0, 0, 1'b1, rows[0]);
    eng_cycle(1'b1, rows[0], 1'b0, 0);
    eng_cycle(1'b1, rows[0], 1'b0, 0);

    // read and write of one row in one cycle return the old data
    if (!ONE_PORT) begin
      for (int k = 0; k < 2; k++) begin
        eng_cycle(1'b1, rows[k], 1'b1, rows[k]);
        eng_cycle(1'b1, rows[k], 1'b1, rows[k]);
        eng_cycle(1'b1, rows[k], 1'b0, 0);
        eng_cycle(1'b1, rows[k], 1'b1, rows[1-k]);
        eng_cycle(1'b1, rows[1-k], 1'b0, 0);
      end
    end
    spare_traffic(rows, 24);

    // the same in transparent mode
    idle_inputs();
    nx_mode = MODE_TRANSP;
    idle(1);
    spare_traffic(rows, 24);

    // a remap change while a write is pending: the write stays in its spare row
    idle_inputs();
    nx_mode = MODE_FUNC;
    idle(1);
    eng_cycle(1'b0, 0, 1'b1, rows[0]);
    nx_remap = map;
    nx_remap.row0_valid = 1'b0;
    idle(2);
    nx_remap = map;
    idle(1);
    eng_cycle(1'b1, rows[0], 1'b0, 0);
    swapped = map;
    swapped.row0 = map.row1;
    swapped.row1 = map.row0;
    eng_cycle(1'b0, 0, 1'b1, rows[1]);
    nx_remap = swapped;
    idle(1);
    eng_cycle(1'b1, rows[0], 1'b0, 0);
    eng_cycle(1'b1, rows[1], 1'b0, 0);
    eng_cycle(1'b0, 0, 1'b1, rows[0]);
    nx_remap = map;
    eng_cycle(1'b1, rows[1], 1'b0, 0);
    eng_cycle(1'b1, rows[0], 1'b0, 0);
    nx_remap = map;
    idle(2);

    // March (w, r) in logical space, over the remapped rows and their neighbours
    nx_mode = MODE_MARCH;
    idle(2);
    for (int pol = 0; pol < 2; pol++) begin
      for (int k = 0; k < 2; k++) begin
        test_op(1'b1, 1'b0, rows[k], BG_SOLID, !1'(pol));
        test_op(1'b1, 1'b0, rows[k], BG_SOLID, 1'(pol));
        test_op(1'b0, 1'b0, rows[k], BG_SOLID, 1'(pol));
      end
      for (int r = 0; r < 4; r++) begin
        test_op(1'b1, 1'b0, r, BG_CHECKER, 1'(pol));
        test_op(1'b0, 1'b0, r, BG_CHECKER, 1'(pol));
      end
      for (int r = DEPTH - 4; r < DEPTH; r++) begin
        test_op(1'b1, 1'b0, r, BG_ROW, !1'(pol));
        test_op(1'b0, 1'b0, r, BG_ROW, !1'(pol));
      end
    end

    // March (w, r) on the spare rows in physical space
    for (int pol = 0; pol < 2; pol++) begin
      for (int r = DEPTH; r < DEPTH + 2; r++) begin
        test_op(1'b1, 1'b1, r, BG_COL, !1'(pol));
        test_op(1'b1, 1'b1, r, BG_COL, 1'(pol));
        test_op(1'b0, 1'b1, r, BG_COL, 1'(pol));
      end
      test_op(1'b1, 1'b1, DEPTH, BG_CHECKER, 1'(pol));
      test_op(1'b1, 1'b1, DEPTH + 1, BG_CHECKER, 1'(pol));
      test_op(1'b0, 1'b1, DEPTH, BG_CHECKER, 1'(pol));
      test_op(1'b0, 1'b1, DEPTH + 1, BG_CHECKER, 1'(pol));
    end
    idle(8);

    // a stuck cell of spare row 0, seen by a read in the cycle after a write
    // that stores the other value there
    stuck_level = 1'($urandom);
    nx_remap = map;
    nx_remap.col_valid = 1'b0;
    idle(2);
    stuck_on[0]    = 1'b1;
    stuck_bit[0]   = STUCK_COL;
    stuck_value[0] = stuck_level;
    if (stuck_level) force g_dut.dut.u_spare.rows_q[0][STUCK_COL] = 1'b1;
    else force g_dut.dut.u_spare.rows_q[0][STUCK_COL] = 1'b0;
    ref_spare[0][STUCK_COL] = stuck_level;
    nx_mode = MODE_FUNC;
    idle(1);
    for (int i = 0; i < 3; i++) begin
      eng_write_bit(rows[0], STUCK_COL, !stuck_level);
      eng_cycle(1'b1, rows[0], 1'b0, 0);
    end
    if (!ONE_PORT) begin
      eng_write_bit(rows[0], STUCK_COL, !stuck_level);
      eng_cycle(1'b1, rows[0], 1'b1, rows[0]);
      eng_cycle(1'b1, rows[0], 1'b0, 0);
    end
    nx_mode = MODE_MARCH;
    idle(2);
    for (int pol = 0; pol < 2; pol++) begin
      test_op(1'b1, 1'b0, rows[0], BG_SOLID, 1'(pol));
      test_op(1'b0, 1'b0, rows[0], BG_SOLID, 1'(pol));
      test_op(1'b1, 1'b1, DEPTH, BG_SOLID, 1'(pol));
      test_op(1'b0, 1'b1, DEPTH, BG_SOLID, 1'(pol));
    end
    idle(8);
    release g_dut.dut.u_spare.rows_q[0][STUCK_COL];
    stuck_on[0] = 1'b0;
    idle(2);
  endtask

  // more than 255 failing reads, then a clear
  task automatic saturation_test();
    idle_inputs();
    nx_mode = MODE_MARCH;
    nx_clr  = 1'b1;
    step();
    idle_inputs();
    nx_op = make_op(1'b1, 1'b1, 0, BG_SOLID, 1'b0);
    step();
    for (int i = 0; i < 300; i++) begin
      nx_op = make_op(1'b0, 1'b1, 0, BG_SOLID, 1'b1);
      step();
    end
    idle(8);
    if (fail_cnt !== '1 || !fail_flag) fail("fail count did not saturate");
    nx_clr = 1'b1;
    step();
    idle(2);
    if (fail_cnt !== '0 || fail_flag) fail("clear did not reset the fail count");
  endtask

  // capture timing with fails on consecutive cycles
  task automatic capture_test();
    idle_inputs();
    nx_mode = MODE_MARCH;
    auto_cap = 1'b0;
    nx_op = make_op(1'b1, 1'b1, 1, BG_COL, 1'b0);
    step();
    nx_op = make_op(1'b1, 1'b1, 2, BG_COL, 1'b1);
    step();
    for (int i = 0; i < 4; i++) begin
      nx_op = make_op(1'b0, 1'b1, 1 + i % 2, BG_CHECKER, 1'(i / 2));
      step();
    end
    idle_inputs();
    // the second read fails, its record shows two cycles from now
    repeat (2 + CAP_LAT) step();
    nx_cap_load = 1'b1;
    step();
    nx_cap_load = 1'b0;
    idle(4);
    auto_cap = 1'b1;
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    cyc    = 0;
    auto_cap = 1'b1;
    for (int k = 0; k < 2; k++) begin
      spare_known[k] = 1'b0;
      stuck_on[k] = 1'b0;
    end
    foreach (cov_col[i]) cov_col[i] = 0;
    nx_rst_n    = 1'b0;
    nx_mode     = MODE_FENCED;
    nx_remap    = '0;
    nx_cmp_mask = '0;
    idle_inputs();
    rst_n = 1'b0;
    mode = MODE_FENCED;
    remap = '0;
    op = '0;
    cmp_mask = '0;
    clr = 1'b0;
    cap_load = 1'b0;
    eng_re = 1'b0;
    eng_we = 1'b0;
    eng_raddr = '0;
    eng_waddr = '0;
    eng_wdata = '0;
    reset_model();

    // engine traffic during reset must not reach a record or the flags
    for (int i = 0; i < 6; i++) begin
      nx_eng_re = 1'($urandom);
      nx_eng_raddr = AW'($urandom);
      step();
    end
    for (int r = 0; r < DEPTH; r++) ref_rows[r] = g_dut.u_mem.rows[r];
    idle_inputs();
    nx_rst_n = 1'b1;
    nx_mode  = MODE_FUNC;
    step();

    // functional path before any repair, then a spare row fill
    begin
      knobs_t k;
      k = quiet_knobs(MODE_FUNC);
      k.eng_rd = 60;
      k.eng_wr = 50;
      k.same_row = 20;
      repeat (100) random_cycle(k);
    end
    fill_all(BG_CHECKER, 1'b0);

    // column entries one by one, and none
    for (int c = 0; c <= PW; c++) begin
      knobs_t k;
      k = quiet_knobs(MODE_FUNC);
      k.eng_rd = 70;
      k.eng_wr = 50;
      k.same_row = 30;
      k.remap_row = 30;
      nx_remap = random_remap();
      nx_remap.col_valid = c < PW;
      nx_remap.col = COL_W'(c < PW ? c : 0);
      repeat (40) random_cycle(k);
    end

    // March passes over every background and polarity, both spaces
    nx_cmp_mask = '0;
    for (int bg = 0; bg < 4; bg++) begin
      for (int pol = 0; pol < 2; pol++) begin
        nx_remap = random_remap();
        march_pass(cmb_bg_e'(bg), 1'(pol), 1'b0);
        march_pass(cmb_bg_e'(bg), 1'(pol), 1'b1);
      end
    end

    // compare masks
    for (int m = 0; m < 3; m++) begin
      knobs_t k;
      k = quiet_knobs(MODE_MARCH);
      k.op = 90;
      k.write = 40;
      k.phys = 40;
      k.remap_row = 30;
      idle(8);
      nx_cmp_mask = '0;
      for (int b = 0; b < PW; b++) nx_cmp_mask[b] = chance(m == 2 ? 90 : 25);
      idle(2);
      repeat (150) random_cycle(k);
      idle(8);
    end
    masked_pass_test();
    nx_cmp_mask = '0;
    idle(2);

    stuck_spare_test();
    spare_next_cycle_test();
    capture_test();
    saturation_test();

    // engine accesses while March and fenced own the macro
    for (int m = 0; m < 2; m++) begin
      knobs_t k;
      k = quiet_knobs(m == 0 ? MODE_MARCH : MODE_FENCED);
      k.op = 70;
      k.write = 40;
      k.phys = 30;
      k.out_of_range = 10;
      k.eng_rd = 50;
      k.eng_wr = 50;
      k.remap_row = 30;
      repeat (200) random_cycle(k);
    end

    // reset in the middle of traffic keeps the spare rows
    begin
      knobs_t k;
      k = quiet_knobs(MODE_MARCH);
      k.op = 90;
      k.write = 30;
      repeat (20) random_cycle(k);
      idle_inputs();
      nx_rst_n = 1'b0;
      nx_mode  = MODE_FENCED;
      repeat (3) step();
      nx_rst_n = 1'b1;
      nx_mode  = MODE_MARCH;
      step();
      cov_reset_mid++;
    end

    // everything at once
    begin
      knobs_t k;
      k.mode = MODE_FUNC;
      k.op = 80;
      k.write = 40;
      k.phys = 30;
      k.out_of_range = 5;
      k.eng_rd = 50;
      k.eng_wr = 40;
      k.same_row = 20;
      k.remap_row = 25;
      k.clr = 1;
      k.mode_switch = 30;
      k.remap_change = 3;
      repeat (RANDOM_CYCLES) random_cycle(k);
    end
    idle(10);

    // every case must have been seen
    begin
      string missing;
      missing = "";
      if (cov_func_rd == 0) missing = {missing, " func_rd"};
      if (cov_func_wr == 0) missing = {missing, " func_wr"};
      if (!ONE_PORT && cov_same_row == 0) missing = {missing, " same_row"};
      if (!ONE_PORT && cov_same_row_spare == 0) missing = {missing, " same_row_spare"};
      if (cov_remap_rd == 0) missing = {missing, " remap_rd"};
      if (cov_remap_wr == 0) missing = {missing, " remap_wr"};
      for (int c = 0; c <= PW; c++)
      if (cov_col[c] == 0) missing = {missing, $sformatf(" col%0d", c)};
      if (cov_drop_march == 0) missing = {missing, " drop_march"};
      if (cov_drop_fenced == 0) missing = {missing, " drop_fenced"};
      for (int p = 0; p < 2; p++)
      for (int bg = 0; bg < 4; bg++)
      for (int pol = 0; pol < 2; pol++)
      if (cov_bg_pol[p][bg][pol] == 0)
        missing = {missing, $sformatf(" bg%0d_pol%0d_phys%0d", bg, pol, p)};
      if (cov_spare_rd == 0) missing = {missing, " spare_rd"};
      if (cov_spare_wr == 0) missing = {missing, " spare_wr"};
      if (cov_log_spare_rd == 0) missing = {missing, " logical_spare_rd"};
      if (cov_past_depth == 0) missing = {missing, " past_depth"};
      if (cov_pass == 0) missing = {missing, " pass"};
      if (cov_fail == 0) missing = {missing, " fail"};
      if (cov_multi == 0) missing = {missing, " multi"};
      if (cov_masked == 0) missing = {missing, " masked"};
      if (cov_col_shifted_fail == 0) missing = {missing, " shifted_fail_col"};
      if (cov_cap == 0) missing = {missing, " capture"};
      if (cov_saturated == 0) missing = {missing, " saturation"};
      if (cov_clr == 0) missing = {missing, " clear"};
      if (cov_stuck_fail == 0) missing = {missing, " stuck_spare"};
      if (cov_reset_mid == 0) missing = {missing, " reset"};
      if (cov_next_eng == 0) missing = {missing, " next_cycle_engine"};
      if (cov_next_transp == 0) missing = {missing, " next_cycle_transparent"};
      if (cov_next_march == 0) missing = {missing, " next_cycle_march"};
      if (cov_next_phys == 0) missing = {missing, " next_cycle_physical"};
      if (cov_next_stuck == 0) missing = {missing, " next_cycle_stuck"};
      if (cov_remap_pending == 0) missing = {missing, " remap_pending_write"};
      if (missing != "") fail({"not covered:", missing});
    end
    $display(
        "tb %0dx%0d %s: %0d cycles, %0d records (%0d fail, %0d multi), %0d captures, %0d errors",
        DEPTH, WIDTH, ONE_PORT ? "1p" : "2p", cyc, cov_pass + cov_fail, cov_fail, cov_multi,
        cov_cap, errors);
    done = 1'b1;
  end

endmodule
