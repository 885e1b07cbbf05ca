`define MISMATCH(text) \
  begin \
    $display("tb_hub_fuse: mismatch at %0t: %s", $time, text); \
    errors++; \
  end

// the store's array, behind the macro in netlist builds
`ifdef CMB_HUB_FAKERAM
`define STORE_MEM u_store.u_ram.u_macro.mem_q
`else
`define STORE_MEM u_store.u_ram.mem_q
`endif

module tb;

  import cmb_hub_pkg::*;

`ifdef HUB_SMALL
  localparam cmb_hub_cfg_t CFG = HUB_CFG_SMALL;
`else
  localparam cmb_hub_cfg_t CFG = HUB_CFG_DEFAULT;
`endif
  localparam int unsigned NENG = CFG.neng;
  localparam int unsigned NWORD = MACROS * NENG;
  localparam int unsigned FW = CFG.fuse_words;
  localparam int unsigned FAW = $clog2(FW);
  localparam int unsigned USERS = 4;
  localparam int unsigned USER_FUSE = 1;
  localparam int unsigned USER_WINDOW = 3;
  localparam int unsigned LOAD_BUDGET = 1500;
  localparam int unsigned TIMEOUT = 200_000;

  logic clk;
  logic rst_n;
  int errors;
  int seed;

  // store and its users
  cmb_hub_store_req_t [USERS-1:0] store_req;
  logic [USERS-1:0] store_gnt;
  cmb_hub_store_rsp_t [USERS-1:0] store_rsp;
  logic [NWORD-1:0] dirty;
  logic [NWORD-1:0] held;
  cmb_hub_store_req_t win_req;

  // fuse controller
  logic prog;
  logic reload;
  logic abort;
  logic rd_req;
  logic [FAW-1:0] rd_addr;
  logic rd_ack;
  logic [31:0] rd_data;
  logic rd_err;
  logic pg_req;
  logic [FAW-1:0] pg_addr;
  logic [31:0] pg_data;
  logic pg_ack;
  logic pg_err;
  logic ready;
  logic loading;
  logic busy;
  cmb_hub_cmd_e cmd;
  logic [FUSE_NEXT_W-1:0] fuse_next;
  logic [LOAD_ERR_W-1:0] load_err_cnt;
  logic load_done;
  logic load_err;
  logic prog_done;
  logic prog_fail;
  logic fuse_full;
  logic parity_err;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign store_req[0] = '0;
  assign store_req[2] = '0;
  assign store_req[USER_WINDOW] = win_req;

  cmb_hub_store #(
      .CFG(CFG),
      .USERS(USERS),
      .USER_SERVE(0),
      .req_t(cmb_hub_store_req_t),
      .rsp_t(cmb_hub_store_rsp_t)
  ) u_store (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (store_req),
      .gnt_o  (store_gnt),
      .rsp_o  (store_rsp),
      .dirty_o(dirty),
      .held_o (held)
  );

  cmb_hub_fuse #(
      .CFG(CFG),
      .store_req_t(cmb_hub_store_req_t),
      .store_rsp_t(cmb_hub_store_rsp_t)
  ) u_fuse (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .prog_i        (prog),
      .reload_i      (reload),
      .abort_i       (abort),
      .dirty_i       (dirty),
      .store_req_o   (store_req[USER_FUSE]),
      .store_gnt_i   (store_gnt[USER_FUSE]),
      .store_rsp_i   (store_rsp[USER_FUSE]),
      .fuse_rd_req_o (rd_req),
      .fuse_rd_addr_o(rd_addr),
      .fuse_rd_ack_i (rd_ack),
      .fuse_rd_data_i(rd_data),
      .fuse_rd_err_i (rd_err),
      .fuse_pg_req_o (pg_req),
      .fuse_pg_addr_o(pg_addr),
      .fuse_pg_data_o(pg_data),
      .fuse_pg_ack_i (pg_ack),
      .fuse_pg_err_i (pg_err),
      .ready_o       (ready),
      .loading_o     (loading),
      .busy_o        (busy),
      .cmd_o         (cmd),
      .fuse_next_o   (fuse_next),
      .load_err_cnt_o(load_err_cnt),
      .load_done_o   (load_done),
      .load_err_o    (load_err),
      .prog_done_o   (prog_done),
      .prog_fail_o   (prog_fail),
      .fuse_full_o   (fuse_full),
      .parity_err_o  (parity_err)
  );

  // fuse array: programming ORs in the bits that are not stuck at zero
  logic [31:0] fmem[FW];
  logic [31:0] stuck[FW];
  bit rd_fail[FW];
  bit pg_fail[FW];
  int lat_min;
  int lat_max;
  int lat_now;
  int age;
  int reads;
  int programs;

  assign rd_ack  = rd_req && (age + 1 >= lat_now);
  assign pg_ack  = pg_req && (age + 1 >= lat_now);
  assign rd_err  = rd_fail[rd_addr];
  assign rd_data = rd_fail[rd_addr] ? 32'hDEAD_BEEF ^ fmem[rd_addr] : fmem[rd_addr];
  assign pg_err  = pg_fail[pg_addr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age     <= 0;
      lat_now <= lat_min;
    end else if (rd_ack || pg_ack) begin
      age     <= 0;
      lat_now <= $urandom_range(lat_max, lat_min);
      if (rd_ack) begin
        reads <= reads + 1;
      end
      if (pg_ack) begin
        programs <= programs + 1;
        if (!pg_fail[pg_addr]) begin
          fmem[pg_addr] <= fmem[pg_addr] | (pg_data & ~stuck[pg_addr]);
        end
      end
    end else if (rd_req || pg_req) begin
      age <= age + 1;
    end
  end

  // array side checks of the port protocol
  logic last_ack;
  logic [FAW-1:0] last_addr;
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_req && pg_req) begin
        `MISMATCH($sformatf("read and program requested together"));
      end
      if ((rd_req || pg_req) && age > 0 && (rd_req ? rd_addr : pg_addr) != last_addr) begin
        `MISMATCH($sformatf("fuse address moved during a request"));
      end
    end
    last_ack  <= rd_ack || pg_ack;
    last_addr <= rd_req ? rd_addr : pg_addr;
  end

  // events
  int n_load_done;
  int n_load_err;
  int n_prog_done;
  int n_prog_fail;
  int n_fuse_full;
  int n_parity;
  always @(posedge clk) begin
    if (rst_n) begin
      n_load_done += int'(load_done);
      n_load_err += int'(load_err);
      n_prog_done += int'(prog_done);
      n_prog_fail += int'(prog_fail);
      n_fuse_full += int'(fuse_full);
      n_parity += int'(parity_err);
    end
  end

  task automatic clear_events();
    n_load_done = 0;
    n_load_err  = 0;
    n_prog_done = 0;
    n_prog_fail = 0;
    n_fuse_full = 0;
    n_parity    = 0;
  endtask

  // reference model
  logic [31:0] e_fmem[FW];
  logic [31:0] e_store[NWORD];
  bit e_dirty[NWORD];
  bit e_corrupt[NWORD];
  int e_next;
  int e_errcnt;
  bit e_full;
  bit e_fail;
  int n_written;
  int n_passed;
  int n_voided;
  int n_bad;

  function automatic logic [7:0] crc8(logic [55:0] message);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int i = 55; i >= 0; i--) begin
      logic top;
      top = crc[7] ^ message[i];
      crc = {crc[6:0], 1'b0};
      if (top) begin
        crc = crc ^ 8'h07;
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] header_body(int eng, int macro, logic [31:0] repair);
    logic [31:0] head;
    head = 32'(eng) << 13 | 32'(macro) << 8;
    return head | 32'(crc8({head[31:8], repair}));
  endfunction

  function automatic logic [31:0] header(int eng, int macro, logic [31:0] repair);
    return header_body(eng, macro, repair) | 32'hC000_0000;
  endfunction

  task automatic ref_load();
    e_next   = 0;
    e_errcnt = 0;
    for (int w = 0; w < NWORD; w++) begin
      e_store[w] = '0;
      e_dirty[w] = 1'b0;
    end
    for (int k = 0; k < FW / 2; k++) begin
      logic [31:0] h;
      logic [31:0] r;
      bit he;
      bit re;
      bit blank;
      bit void_rec;
      bit valid;
      int eng;
      int macro;
      h = e_fmem[2*k];
      r = e_fmem[2*k+1];
      he = rd_fail[2*k];
      re = rd_fail[2*k+1];
      eng = int'(h[15:13]);
      macro = int'(h[12:8]);
      blank = !he && !re && h == 0 && r == 0;
      void_rec = !he && h[29];
      valid = !he && !re && h[31:30] == 2'b11 && !h[29] && h[28:16] == 0 && eng < NENG &&
          macro < MACROS && h == header(eng, macro, r);
      if (!blank) begin
        e_next = 2 * k + 2;
      end
      if (valid) begin
        e_store[eng*MACROS+macro] = r;
      end else if (!blank && !void_rec) begin
        n_bad++;
        if (e_errcnt < 255) begin
          e_errcnt++;
        end
      end
    end
  endtask

  function automatic bit ref_pg(int w, logic [31:0] d);
    if (!pg_fail[w]) begin
      e_fmem[w] = e_fmem[w] | (d & ~stuck[w]);
    end
    return pg_fail[w];
  endfunction

  function automatic bit ref_rd_is(int w, logic [31:0] d);
    return !rd_fail[w] && e_fmem[w] == d;
  endfunction

  // 0 written, 1 passed over, 2 failed, 3 full
  function automatic int ref_attempt(int eng, int macro, logic [31:0] repair);
    int a;
    bit ok;
    a = e_next;
    if (a + 2 > FW) begin
      return 3;
    end
    if (!ref_rd_is(a, 0) || !ref_rd_is(a + 1, 0)) begin
      return 1;
    end
    ok = !ref_pg(a + 1, repair);
    ok = ok && !ref_pg(a, header_body(eng, macro, repair));
    ok = ok && ref_rd_is(a + 1, repair) && ref_rd_is(a, header_body(eng, macro, repair));
    ok = ok && !ref_pg(a, 32'hC000_0000);
    ok = ok && ref_rd_is(a, header(eng, macro, repair));
    if (ok) begin
      return 0;
    end
    void'(ref_pg(a, 32'h2000_0000));
    return 2;
  endfunction

  task automatic ref_program(int abort_after);
    int records;
    records = 0;
    e_full  = 0;
    e_fail  = 0;
    for (int w = 0; w < NWORD; w++) begin
      int failures;
      int outcome;
      if (!e_dirty[w] || e_corrupt[w]) begin
        continue;
      end
      if (abort_after >= 0 && records >= abort_after) begin
        break;
      end
      failures = 0;
      forever begin
        outcome = ref_attempt(w / MACROS, w % MACROS, e_store[w]);
        if (outcome == 3) begin
          break;
        end
        e_next += 2;
        if (outcome == 0) begin
          e_dirty[w] = 1'b0;
          n_written++;
          break;
        end
        n_passed += int'(outcome == 1);
        if (outcome == 2) begin
          n_voided++;
          failures++;
          if (failures == 2) begin
            break;
          end
        end
      end
      records++;
      if (outcome == 3) begin
        e_full = 1;
        break;
      end
      if (failures == 2) begin
        e_fail = 1;
        break;
      end
    end
  endtask

  // stimulus helpers
  task automatic win_access(bit write, int addr, logic [31:0] data, output logic [31:0] old,
                            output bit perr);
    @(negedge clk);
    win_req           = '0;
    win_req.valid     = 1'b1;
    win_req.write     = write;
    win_req.set_dirty = write;
    win_req.set_held  = write;
    win_req.addr      = STORE_ADDR_W'(addr);
    win_req.wdata     = data;
    #1;
    while (!store_gnt[USER_WINDOW]) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    win_req = '0;
    @(negedge clk);
    if (!store_rsp[USER_WINDOW].valid) begin
      `MISMATCH($sformatf("window response missing"));
    end
    old  = store_rsp[USER_WINDOW].rdata;
    perr = store_rsp[USER_WINDOW].perr;
  endtask

  task automatic win_write(int addr, logic [31:0] data);
    logic [31:0] old;
    bit perr;
    win_access(1'b1, addr, data, old, perr);
    if (old != e_store[addr] || perr) begin
      `MISMATCH($sformatf(
                "store word %0d read %h before the write, expected %h", addr, old, e_store[addr]));
    end
    if (data != e_store[addr]) begin
      e_dirty[addr] = 1'b1;
    end
    e_store[addr] = data;
  endtask

  task automatic pulse(ref logic sig);
    @(negedge clk);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  task automatic wait_idle(string what);
    int n;
    n = 0;
    @(negedge clk);
    while (busy || !ready) begin
      @(negedge clk);
      n++;
      if (n > TIMEOUT) begin
        `MISMATCH($sformatf("%s did not end", what));
        return;
      end
    end
    repeat (3) @(negedge clk);
  endtask

  task automatic check_load(string what);
    ref_load();
    for (int w = 0; w < NWORD; w++) begin
      logic [33:0] raw;
      raw = `STORE_MEM[w];
      if (raw[31:0] != e_store[w] || raw[32] != ^raw[15:0] || raw[33] != ^raw[31:16]) begin
        `MISMATCH($sformatf("%s: store word %0d is %h, expected %h", what, w, raw, e_store[w]));
      end
    end
    if (dirty != '0 || held != '0) begin
      `MISMATCH($sformatf("%s: DIRTY or HELD set after the load", what));
    end
    if (32'(fuse_next) != e_next || 32'(load_err_cnt) != e_errcnt) begin
      `MISMATCH($sformatf(
                "%s: FUSE_NEXT %0d LOAD_ERR_CNT %0d, expected %0d and %0d",
                what,
                fuse_next,
                load_err_cnt,
                e_next,
                e_errcnt
                ));
    end
    if (n_load_done != 1 || n_load_err != int'(e_errcnt != 0)) begin
      `MISMATCH($sformatf("%s: %0d LOAD_DONE and %0d LOAD_ERR events", what, n_load_done, n_load_err
                ));
    end
  endtask

  task automatic check_program(string what);
    for (int w = 0; w < FW; w++) begin
      if (fmem[w] != e_fmem[w]) begin
        `MISMATCH($sformatf("%s: fuse word %0d is %h, expected %h", what, w, fmem[w], e_fmem[w]));
      end
    end
    for (int w = 0; w < NWORD; w++) begin
      if (dirty[w] != e_dirty[w]) begin
        `MISMATCH($sformatf(
                  "%s: DIRTY of word %0d is %b, expected %b", what, w, dirty[w], e_dirty[w]));
      end
    end
    if (32'(fuse_next) != e_next) begin
      `MISMATCH($sformatf("%s: FUSE_NEXT %0d, expected %0d", what, fuse_next, e_next));
    end
    if (n_prog_done != 1 || n_prog_fail != int'(e_fail) || n_fuse_full != int'(e_full)) begin
      `MISMATCH($sformatf(
                "%s: events PROG_DONE %0d PROG_FAIL %0d FUSE_FULL %0d, expected 1 %0d %0d",
                what,
                n_prog_done,
                n_prog_fail,
                n_fuse_full,
                e_fail,
                e_full
                ));
    end
  endtask

  // fuse images
  task automatic blank_array();
    for (int w = 0; w < FW; w++) begin
      fmem[w]    = '0;
      stuck[w]   = '0;
      rd_fail[w] = 1'b0;
      pg_fail[w] = 1'b0;
    end
  endtask

  function automatic logic [31:0] random_repair();
    unique case ($urandom_range(
        5
    ))
      0: return '0;
      1: return 32'h8380_0000;
      default: return $urandom();
    endcase
  endfunction

  // pairs up to used, of every class; read errors on some words
  task automatic random_image(int used, int err_pct);
    blank_array();
    for (int k = 0; k < used; k++) begin
      int eng;
      int macro;
      logic [31:0] r;
      logic [31:0] h;
      eng   = $urandom_range(NENG - 1);
      macro = $urandom_range(MACROS - 1);
      r     = random_repair();
      h     = header(eng, macro, r);
      unique case ($urandom_range(
          11
      ))
        0: begin
          h = '0;
          r = '0;
        end
        1: h = h | 32'h2000_0000;
        2: h = 32'h2000_0000 | $urandom_range(255);
        3: h = h ^ (32'h1 << $urandom_range(7));
        4: h = header_body(eng, macro, r);
        5: h = h | (32'h1 << $urandom_range(28, 16));
        6: begin
          h = 32'h4000_0000 | header_body(eng, macro, r);
        end
        7: begin
          macro = $urandom_range(31, 24);
          h = header(eng, macro, r);
        end
        8: begin
          h = '0;
          r = $urandom() | 1;
        end
        9: begin
          eng = $urandom_range(7);
          h   = header(eng, macro, r);
        end
        default: ;
      endcase
      fmem[2*k]   = h;
      fmem[2*k+1] = r;
    end
    for (int w = 0; w < FW; w++) begin
      rd_fail[w] = ($urandom_range(99) < err_pct);
      e_fmem[w]  = fmem[w];
    end
  endtask

  task automatic sync_ref();
    for (int w = 0; w < FW; w++) begin
      e_fmem[w] = fmem[w];
    end
  endtask

  task automatic do_reload(string what);
    clear_events();
    sync_ref();
    pulse(reload);
    wait_idle(what);
    check_load(what);
  endtask

  // a few words made dirty through the window, some written with their own value
  task automatic make_dirty(int count);
    for (int i = 0; i < count; i++) begin
      int w;
      w = $urandom_range(NWORD - 1);
      win_write(w, ($urandom_range(3) == 0) ? e_store[w] : random_repair());
    end
  endtask

  task automatic do_program(string what, int abort_after);
    clear_events();
    sync_ref();
    fork
      pulse(prog);
      if (abort_after >= 0) begin
        repeat (2) @(negedge clk);
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
      end
    join
    wait_idle(what);
    ref_program(abort_after);
    check_program(what);
  endtask

  // tests
  task automatic test_budget();
    int cycles;
    blank_array();
    for (int k = 0; k < FW / 2; k++) begin
      int eng;
      int macro;
      eng = $urandom_range(NENG - 1);
      macro = $urandom_range(MACROS - 1);
      fmem[2*k+1] = $urandom();
      fmem[2*k] = header(eng, macro, fmem[2*k+1]);
    end
    sync_ref();
    lat_min = 4;
    lat_max = 4;
    rst_n   = 1'b0;
    repeat (3) @(negedge clk);
    clear_events();
    @(posedge clk);
    #1 rst_n = 1'b1;
    cycles = 0;
    while (!ready && cycles < 4 * LOAD_BUDGET) begin
      @(posedge clk);
      cycles++;
    end
    $display("tb_hub_fuse: load of %0d words answered in 4 cycles took %0d cycles", FW, cycles);
    if (FW == MAX_FUSE_WORDS && cycles > LOAD_BUDGET) begin
      `MISMATCH($sformatf("load took %0d cycles, budget %0d", cycles, LOAD_BUDGET));
    end
    repeat (3) @(negedge clk);
    check_load("budget load");
  endtask

  task automatic test_loads(int rounds);
    for (int i = 0; i < rounds; i++) begin
      lat_min = 1;
      lat_max = 5;
      random_image($urandom_range(FW / 2), (i % 2) ? 4 : 0);
      do_reload($sformatf("random load %0d", i));
    end
  endtask

  // program after a random load, with faults in the pairs ahead
  task automatic test_program(int rounds);
    for (int i = 0; i < rounds; i++) begin
      int ahead;
      lat_min = 1;
      lat_max = 4;
      random_image($urandom_range(FW / 4), 0);
      do_reload($sformatf("program %0d load", i));
      ahead = e_next;
      for (int w = ahead; w < FW && w < ahead + 24; w++) begin
        unique case ($urandom_range(
            15
        ))
          0: stuck[w] = 32'h1 << $urandom_range(31);
          1: pg_fail[w] = 1'b1;
          2: rd_fail[w] = 1'b1;
          3: fmem[w] = 32'h1 << $urandom_range(31);
          default: ;
        endcase
      end
      make_dirty($urandom_range(1, 6));
      do_program($sformatf("program %0d", i), -1);
      for (int w = 0; w < FW; w++) begin
        rd_fail[w] = 1'b0;
      end
      do_reload($sformatf("program %0d reload", i));
    end
  endtask

  task automatic test_fail_full_abort();
    lat_min = 1;
    lat_max = 3;

    // every word stuck: both attempts fail
    blank_array();
    sync_ref();
    do_reload("fail load");
    for (int w = 0; w < FW; w++) begin
      stuck[w] = '1;
    end
    make_dirty(3);
    do_program("prog fail", -1);

    // array full after one record
    blank_array();
    random_image(FW / 2 - 1, 0);
    for (int w = FW - 2; w < FW; w++) begin
      fmem[w] = '0;
    end
    do_reload("full load");
    win_write(0, 32'h1234_5678);
    win_write(NWORD - 1, 32'h0BAD_F00D);
    do_program("fuse full", -1);

    // abort during the first record
    blank_array();
    do_reload("abort load");
    make_dirty(5);
    do_program("abort", 1);

    // nothing dirty
    do_reload("idle load");
    programs = 0;
    do_program("nothing dirty", -1);
    if (programs != 0) begin
      `MISMATCH($sformatf("PROGRAM with no dirty word programmed the array"));
    end

    // a dirty word with a parity error is passed by and stays dirty
    blank_array();
    do_reload("parity load");
    win_write(5, 32'h0000_00A5);
    win_write(7, 32'h0000_5A00);
    `STORE_MEM[5][3] = ~`STORE_MEM[5][3];
    e_corrupt[5] = 1'b1;
    do_program("parity program", -1);
    e_corrupt[5] = 1'b0;
    if (n_parity != 1 || !dirty[5]) begin
      `MISMATCH($sformatf("%0d PARITY_ERR events, DIRTY of the bad word %b", n_parity, dirty[5]));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    n_written = 0;
    n_passed = 0;
    n_voided = 0;
    n_bad = 0;
    rst_n = 1'b0;
    prog = 1'b0;
    reload = 1'b0;
    abort = 1'b0;
    win_req = '0;
    reads = 0;
    programs = 0;
    lat_min = 4;
    lat_max = 4;
    blank_array();
    clear_events();

    test_budget();
    test_loads(12);
    test_program(12);
    test_fail_full_abort();

    $display(
        "tb_hub_fuse: %0d bad pairs loaded, %0d records written, %0d pairs passed over, %0d voided",
        n_bad, n_written, n_passed, n_voided);
    if (errors == 0) begin
      $display("tb_hub_fuse: PASS");
    end else begin
      $display("tb_hub_fuse: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
