module tb;

  timeunit 1ns; timeprecision 1ps;

  `define ON_MEM(CALL) if (one_port) u_sram1.CALL; else u_sram2.CALL

  localparam int unsigned DEPTH = 32;
  localparam int unsigned PW = 8;
  localparam int unsigned AW = 5;
  localparam int unsigned ENG_DEPTH = 64;
  localparam int unsigned ENG_W = 16;
  localparam int unsigned ENG_AW = 6;
  localparam logic [31:0] IDCODE_A = 32'h1cb0_0001;
  localparam logic [31:0] IDCODE_B = 32'h1234_5679;

  logic clk;
  logic rst_n;
  int unsigned failures;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle++;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failures++;
      $error("check failed at %0t: %s", $time, what);
    end
  endfunction

  function automatic void check_value(logic [63:0] seen, logic [63:0] expected, string what);
    check(seen === expected, $sformatf("%s: expected %h seen %h", what, expected, seen));
  endfunction

  // sram models driven by the testbench
  logic s2_re;
  logic [AW-1:0] s2_raddr;
  logic [PW-1:0] s2_rdata;
  logic s2_we;
  logic [AW-1:0] s2_waddr;
  logic [PW-1:0] s2_wdata;
  logic s1_cs;
  logic s1_we;
  logic [AW-1:0] s1_addr;
  logic [PW-1:0] s1_wdata;
  logic [PW-1:0] s1_rdata;

  cmb_sram_2p_model #(
      .DEPTH(DEPTH),
      .PW(PW),
      .AW(AW)
  ) u_sram2 (
      .clk_i(clk),
      .re_i(s2_re),
      .raddr_i(s2_raddr),
      .rdata_o(s2_rdata),
      .we_i(s2_we),
      .waddr_i(s2_waddr),
      .wdata_i(s2_wdata)
  );

  cmb_sram_1p_model #(
      .DEPTH(DEPTH),
      .PW(PW),
      .AW(AW)
  ) u_sram1 (
      .clk_i(clk),
      .cs_i(s1_cs),
      .we_i(s1_we),
      .addr_i(s1_addr),
      .wdata_i(s1_wdata),
      .rdata_o(s1_rdata)
  );

  // fuse box
  logic f_req;
  logic [4:0] f_addr;
  logic f_ack;
  logic [31:0] f_data;
  logic f_err;

  cmb_fuse_model #(
      .NM(24)
  ) u_fuse (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (f_req),
      .addr_i(f_addr),
      .ack_o (f_ack),
      .data_o(f_data),
      .err_o (f_err)
  );

  // engine on a two-port macro, with a drop switch in between
  logic drop2;
  logic drop2_q;
  logic e2_re;
  logic [ENG_AW-1:0] e2_raddr;
  logic [ENG_W-1:0] e2_rdata;
  logic [ENG_W-1:0] m2_rdata;
  logic e2_we;
  logic [ENG_AW-1:0] e2_waddr;
  logic [ENG_W-1:0] e2_wdata;
  int unsigned e2_read_cycles;

  cmb_eng_2p_model #(
      .DEPTH(ENG_DEPTH),
      .W(ENG_W),
      .AW(ENG_AW)
  ) u_eng2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .re_o(e2_re),
      .raddr_o(e2_raddr),
      .rdata_i(e2_rdata),
      .we_o(e2_we),
      .waddr_o(e2_waddr),
      .wdata_o(e2_wdata)
  );

  cmb_sram_2p_model #(
      .DEPTH(ENG_DEPTH),
      .PW(ENG_W),
      .AW(ENG_AW)
  ) u_emem2 (
      .clk_i(clk),
      .re_i(e2_re && !drop2),
      .raddr_i(e2_raddr),
      .rdata_o(m2_rdata),
      .we_i(e2_we && !drop2),
      .waddr_i(e2_waddr),
      .wdata_i(e2_wdata)
  );

  always @(posedge clk) begin
    drop2_q <= drop2;
    if (e2_re) e2_read_cycles++;
  end
  assign e2_rdata = drop2_q ? '0 : m2_rdata;

  // engine on a one-port macro
  logic drop1;
  logic drop1_q;
  logic e1_cs;
  logic e1_we;
  logic [ENG_AW-1:0] e1_addr;
  logic [ENG_W-1:0] e1_wdata;
  logic [ENG_W-1:0] e1_rdata;
  logic [ENG_W-1:0] m1_rdata;
  int unsigned e1_access_cycles;

  cmb_eng_1p_model #(
      .DEPTH(ENG_DEPTH),
      .W(ENG_W),
      .AW(ENG_AW)
  ) u_eng1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cs_o(e1_cs),
      .we_o(e1_we),
      .addr_o(e1_addr),
      .wdata_o(e1_wdata),
      .rdata_i(e1_rdata)
  );

  cmb_sram_1p_model #(
      .DEPTH(ENG_DEPTH),
      .PW(ENG_W),
      .AW(ENG_AW)
  ) u_emem1 (
      .clk_i(clk),
      .cs_i(e1_cs && !drop1),
      .we_i(e1_we),
      .addr_i(e1_addr),
      .wdata_i(e1_wdata),
      .rdata_o(m1_rdata)
  );

  always @(posedge clk) begin
    drop1_q <= drop1 && e1_cs && !e1_we;
    if (e1_cs) e1_access_cycles++;
  end
  assign e1_rdata = drop1_q ? '0 : m1_rdata;

  // apb driver and a small register slave with wait states
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [31:0] apb_regs[4] = '{default: '0};
  int unsigned apb_setups;
  int unsigned apb_wait;
  int unsigned apb_protocol_errors;
  int unsigned cycles_since_reset;
  int unsigned first_setup_cycle;
  logic [11:0] apb_setup_addr;

  cmb_apb_driver u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .paddr_o(paddr),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      cycles_since_reset = 0;
    end else begin
      cycles_since_reset++;
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      if (penable && !psel) apb_protocol_errors++;
      if (psel && !penable) begin
        if (apb_setups == 0) first_setup_cycle = cycles_since_reset;
        apb_wait = apb_setups % 3;
        apb_setups++;
        apb_setup_addr = paddr;
      end else if (psel && penable && !pready) begin
        if (paddr !== apb_setup_addr) apb_protocol_errors++;
        if (apb_wait == 0) begin
          pready <= 1'b1;
          if (paddr >= 12'h010 || (pwrite && pstrb != 4'hf)) pslverr <= 1'b1;
          else if (pwrite) apb_regs[paddr[3:2]] = pwdata;
          else prdata <= apb_regs[paddr[3:2]];
        end else begin
          apb_wait--;
        end
      end
    end
  end

  // two stub controllers in one chain: driver, A, B, driver
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo_a;
  logic tdo_b;
  logic oe_a;
  logic oe_b;

  cmb_tap_driver #(
      .HALF_PERIOD_PS(10000)
  ) u_tap (
      .tck_o  (tck),
      .trst_no(trst_n),
      .tms_o  (tms),
      .tdi_o  (tdi),
      .tdo_i  (tdo_b)
  );

  cmb_tap_stub #(
      .IDCODE(IDCODE_A)
  ) u_tap_a (
      .tck_i(tck),
      .trst_ni(trst_n),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo_a),
      .tdo_oe_o(oe_a)
  );

  cmb_tap_stub #(
      .IDCODE(IDCODE_B)
  ) u_tap_b (
      .tck_i(tck),
      .trst_ni(trst_n),
      .tms_i(tms),
      .tdi_i(tdo_a),
      .tdo_o(tdo_b),
      .tdo_oe_o(oe_b)
  );

  // direct macro access, driven and checked at the falling edge
  task automatic mem_write(bit one_port, int row, logic [PW-1:0] data);
    if (one_port) begin
      s1_cs = 1'b1;
      s1_we = 1'b1;
      s1_addr = AW'(row);
      s1_wdata = data;
    end else begin
      s2_we = 1'b1;
      s2_waddr = AW'(row);
      s2_wdata = data;
    end
    @(negedge clk);
    s1_cs = 1'b0;
    s1_we = 1'b0;
    s2_we = 1'b0;
  endtask

  task automatic mem_read(bit one_port, int row, logic [PW-1:0] expected, string what);
    if (one_port) begin
      s1_cs   = 1'b1;
      s1_we   = 1'b0;
      s1_addr = AW'(row);
    end else begin
      s2_re = 1'b1;
      s2_raddr = AW'(row);
    end
    @(negedge clk);
    s1_cs = 1'b0;
    s2_re = 1'b0;
    check_value(one_port ? s1_rdata : s2_rdata, expected, $sformatf(
                "%s port %0d row %0d", what, one_port ? 1 : 2, row));
  endtask

  function automatic void peek_check(bit one_port, int row, logic [PW-1:0] expected, string what);
    check_value(one_port ? u_sram1.peek(row) : u_sram2.peek(row), expected, $sformatf(
                "%s peek port %0d row %0d", what, one_port ? 1 : 2, row));
  endfunction

  task automatic fault_sequence(bit one_port);
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned reads_seen;
    int unsigned writes_seen;
    reads_before  = one_port ? u_sram1.reads() : u_sram2.reads();
    writes_before = one_port ? u_sram1.writes() : u_sram2.writes();
    `ON_MEM(clear_faults());
    `ON_MEM(fill('0));

    // plain access and read hold
    mem_write(one_port, 1, 8'ha5);
    mem_read(one_port, 1, 8'ha5, "plain");
    repeat (2) @(negedge clk);
    check_value(one_port ? s1_rdata : s2_rdata, 8'ha5, "held after idle");
    mem_write(one_port, 2, 8'h3c);
    check_value(one_port ? s1_rdata : s2_rdata, 8'ha5, "held over a write");
    peek_check(one_port, 1, 8'ha5, "plain");

    // stuck-at
    `ON_MEM(add_stuck(3, 0, 1'b1));
    `ON_MEM(add_stuck(3, 7, 1'b0));
    mem_write(one_port, 3, 8'h80);
    mem_read(one_port, 3, 8'h01, "stuck-at");
    mem_write(one_port, 3, 8'hff);
    mem_read(one_port, 3, 8'h7f, "stuck-at");
    peek_check(one_port, 3, 8'h7f, "stuck-at");

    // transition, rising
    `ON_MEM(add_transition(4, 2, 1'b1));
    mem_write(one_port, 4, 8'hff);
    mem_read(one_port, 4, 8'hfb, "rising transition");
    mem_write(one_port, 4, 8'h04);
    mem_read(one_port, 4, 8'h00, "rising transition");

    // transition, falling
    `ON_MEM(add_transition(5, 1, 1'b0));
    `ON_MEM(poke(5, 8'hff));
    mem_write(one_port, 5, 8'h00);
    mem_read(one_port, 5, 8'h02, "falling transition");
    mem_write(one_port, 5, 8'hff);
    mem_read(one_port, 5, 8'hff, "falling transition");
    mem_write(one_port, 5, 8'h00);
    mem_read(one_port, 5, 8'h02, "falling transition");
    mem_write(one_port, 5, 8'hfd);
    mem_read(one_port, 5, 8'hff, "falling transition");

    // coupling between words, rising aggressor inverts
    `ON_MEM(add_coupling(6, 0, 7, 3, 0, 0));
    mem_write(one_port, 6, 8'h01);
    mem_read(one_port, 7, 8'h08, "coupling invert");
    mem_read(one_port, 6, 8'h01, "coupling aggressor");
    mem_write(one_port, 6, 8'h01);
    mem_read(one_port, 7, 8'h08, "coupling no transition");
    mem_write(one_port, 6, 8'h00);
    mem_read(one_port, 7, 8'h08, "coupling other direction");
    mem_write(one_port, 6, 8'h01);
    mem_read(one_port, 7, 8'h00, "coupling invert again");

    // coupling in one word, falling aggressor forces one over the written bit
    `ON_MEM(add_coupling(8, 4, 8, 5, 1, 2));
    `ON_MEM(poke(8, 8'h10));
    mem_write(one_port, 8, 8'h00);
    mem_read(one_port, 8, 8'h20, "coupling force one");
    mem_write(one_port, 8, 8'h00);
    mem_read(one_port, 8, 8'h00, "coupling quiet");
    mem_write(one_port, 8, 8'h10);
    mem_write(one_port, 8, 8'h0f);
    mem_read(one_port, 8, 8'h2f, "coupling force one");

    // coupling forces zero
    `ON_MEM(add_coupling(9, 0, 10, 0, 0, 1));
    `ON_MEM(poke(10, 8'hff));
    mem_write(one_port, 9, 8'h01);
    mem_read(one_port, 10, 8'hfe, "coupling force zero");

    // faulty aggressors never make a transition
    `ON_MEM(add_stuck(11, 0, 1'b0));
    `ON_MEM(add_coupling(11, 0, 12, 0, 0, 0));
    mem_write(one_port, 11, 8'h01);
    mem_read(one_port, 11, 8'h00, "stuck aggressor");
    mem_read(one_port, 12, 8'h00, "stuck aggressor victim");
    `ON_MEM(add_transition(16, 0, 1'b1));
    `ON_MEM(add_coupling(16, 0, 17, 0, 0, 0));
    mem_write(one_port, 16, 8'h01);
    mem_read(one_port, 17, 8'h00, "transition aggressor victim");

    // address decoder
    `ON_MEM(add_addr_alias(13, 14));
    mem_write(one_port, 13, 8'h5a);
    peek_check(one_port, 14, 8'h5a, "alias target");
    peek_check(one_port, 13, 8'h00, "alias source");
    mem_read(one_port, 13, 8'h5a, "alias read");
    mem_write(one_port, 14, 8'hc3);
    mem_read(one_port, 13, 8'hc3, "alias read");

    // counters
    reads_seen  = (one_port ? u_sram1.reads() : u_sram2.reads()) - reads_before;
    writes_seen = (one_port ? u_sram1.writes() : u_sram2.writes()) - writes_before;
    check_value(reads_seen, 23, "read count");
    check_value(writes_seen, 23, "write count");

    // cleared faults and fill
    `ON_MEM(clear_faults());
    mem_write(one_port, 3, 8'h80);
    mem_read(one_port, 3, 8'h80, "after clear");
    mem_write(one_port, 13, 8'h11);
    peek_check(one_port, 13, 8'h11, "after clear");
    `ON_MEM(fill(8'h3c));
    mem_read(one_port, 20, 8'h3c, "fill");
    peek_check(one_port, DEPTH - 1, 8'h3c, "fill");
  endtask

  task automatic same_cycle_2p();
    u_sram2.poke(2, 8'h11);
    s2_re = 1'b1;
    s2_raddr = 2;
    s2_we = 1'b1;
    s2_waddr = 2;
    s2_wdata = 8'h22;
    @(negedge clk);
    s2_re = 1'b0;
    s2_we = 1'b0;
    check_value(s2_rdata, 8'h11, "same-cycle read returns old data");
    mem_read(1'b0, 2, 8'h22, "after same-cycle write");
  endtask

  // fuse requests from the falling edge, latency counted in cycles
  task automatic fuse_read(int macro, output logic [31:0] data, output bit err, output int latency);
    f_req   = 1'b1;
    f_addr  = 5'(macro);
    latency = 0;
    do begin
      @(negedge clk);
      latency++;
    end while (f_ack !== 1'b1 && latency < 100);
    data = f_data;
    err  = f_err;
    @(negedge clk);
    f_req = 1'b0;
  endtask

  task automatic fuse_test();
    logic [31:0] data;
    bit err;
    int latency;
    int lowest;
    int highest;
    u_fuse.set_seed(7);
    u_fuse.set_word(5, 32'hdead_beef);
    u_fuse.set_error(6, 1'b1);

    u_fuse.set_latency(3, 3);
    fuse_read(5, data, err, latency);
    check_value(latency, 3, "fuse latency 3");
    check_value(data, 32'hdead_beef, "fuse word");
    check_value(err, 0, "fuse error clear");
    u_fuse.set_latency(1, 1);
    fuse_read(6, data, err, latency);
    check_value(latency, 1, "fuse latency 1");
    check_value(data, 0, "fuse default word");
    check_value(err, 1, "fuse error set");

    u_fuse.set_latency(1, 8);
    lowest  = 100;
    highest = 0;
    for (int i = 0; i < 200; i++) begin
      fuse_read(i % 24, data, err, latency);
      if (latency < lowest) lowest = latency;
      if (latency > highest) highest = latency;
      check_value(data, (i % 24 == 5) ? 32'hdead_beef : 0, "fuse word");
      check_value(err, i % 24 == 6, "fuse error");
    end
    check_value(lowest, 1, "fuse shortest latency");
    check_value(highest, 8, "fuse longest latency");
    check_value(u_fuse.requests(), 202, "fuse request count");
  endtask

  task automatic apb_test();
    logic [31:0] data;
    bit err;

    // the first transfer starts in the first cycle after reset release
    @(posedge clk);
    rst_n <= 1'b1;
    u_apb.write(12'h004, 32'h1111_2222, err);
    check_value(first_setup_cycle, 1, "apb setup in the first cycle");
    check_value(err, 0, "apb write");
    u_apb.write(12'h008, 32'h3333_4444, err);
    u_apb.read(12'h004, data, err);
    check_value(data, 32'h1111_2222, "apb read back");
    check_value(err, 0, "apb read");
    u_apb.read(12'h008, data, err);
    check_value(data, 32'h3333_4444, "apb read back");
    u_apb.write_strb(12'h00c, 32'hffff_ffff, 4'h3, err);
    check_value(err, 1, "apb partial strobe refused");
    u_apb.read(12'h020, data, err);
    check_value(err, 1, "apb unmapped read refused");
    u_apb.read(12'h00c, data, err);
    check_value(err, 0, "apb read");
    check_value(apb_protocol_errors, 0, "apb protocol");
    check_value(u_apb.transfers(), 7, "apb transfer count");
  endtask

  task automatic engine_2p_test();
    int unsigned reads_before;
    int unsigned cycles_before;

    // fault free, random traffic
    @(negedge clk);
    u_eng2.start(1, 50, 50, 0, ENG_DEPTH - 1);
    repeat (3000) @(negedge clk);
    u_eng2.stop();
    repeat (3) @(negedge clk);
    check_value(u_eng2.errors(), 0, "engine 2p clean errors");
    check(u_eng2.reads_checked() > 1000, "engine 2p reads checked");
    check(u_eng2.writes_done() > 1000, "engine 2p writes done");
    check_value(u_emem2.writes(), u_eng2.writes_done(), "engine 2p writes reached the macro");

    // dropped accesses read zero and leave the shadow alone
    reads_before = u_eng2.reads_checked();
    drop2 = 1'b1;
    u_eng2.set_expect_dropped(1'b1);
    u_eng2.start(2, 50, 50, 0, ENG_DEPTH - 1);
    repeat (500) @(negedge clk);
    u_eng2.stop();
    repeat (3) @(negedge clk);
    drop2 = 1'b0;
    u_eng2.set_expect_dropped(1'b0);
    check_value(u_eng2.errors(), 0, "engine 2p dropped errors");
    check(u_eng2.reads_checked() - reads_before > 200, "engine 2p dropped reads checked");

    // alternating use
    reads_before  = u_eng2.reads_checked();
    cycles_before = e2_read_cycles;
    u_eng2.set_pattern_alternate(1'b1);
    u_eng2.start(3, 100, 100, 0, ENG_DEPTH - 1);
    repeat (400) @(negedge clk);
    u_eng2.stop();
    repeat (3) @(negedge clk);
    u_eng2.set_pattern_alternate(1'b0);
    check_value(e2_read_cycles - cycles_before, 200, "engine 2p alternate reads");
    check_value(u_eng2.errors(), 0, "engine 2p alternate errors");

    // a stuck-at in the macro is caught
    for (int row = 0; row < 8; row++) u_emem2.add_stuck(row, 0, 1'b1);
    u_eng2.start(4, 50, 50, 0, 7);
    repeat (1000) @(negedge clk);
    u_eng2.stop();
    repeat (3) @(negedge clk);
    check(u_eng2.errors() > 0, "engine 2p stuck-at caught");
    $display("engine 2p: %0d mismatches counted with the stuck-at", u_eng2.errors());
  endtask

  task automatic engine_1p_test();
    int unsigned reads_before;
    int unsigned cycles_before;

    @(negedge clk);
    u_eng1.start(11, 40, 40, 0, ENG_DEPTH - 1);
    repeat (3000) @(negedge clk);
    u_eng1.stop();
    repeat (3) @(negedge clk);
    check_value(u_eng1.errors(), 0, "engine 1p clean errors");
    check(u_eng1.reads_checked() > 500, "engine 1p reads checked");
    check(u_eng1.writes_done() > 500, "engine 1p writes done");
    check_value(u_emem1.writes(), u_eng1.writes_done(), "engine 1p writes reached the macro");

    reads_before = u_eng1.reads_checked();
    drop1 = 1'b1;
    u_eng1.set_expect_dropped(1'b1);
    u_eng1.start(12, 50, 50, 0, ENG_DEPTH - 1);
    repeat (500) @(negedge clk);
    u_eng1.stop();
    repeat (3) @(negedge clk);
    drop1 = 1'b0;
    u_eng1.set_expect_dropped(1'b0);
    check_value(u_eng1.errors(), 0, "engine 1p dropped errors");
    check(u_eng1.reads_checked() - reads_before > 100, "engine 1p dropped reads checked");

    cycles_before = e1_access_cycles;
    u_eng1.set_pattern_alternate(1'b1);
    u_eng1.start(13, 50, 50, 0, ENG_DEPTH - 1);
    repeat (400) @(negedge clk);
    u_eng1.stop();
    repeat (3) @(negedge clk);
    u_eng1.set_pattern_alternate(1'b0);
    check_value(e1_access_cycles - cycles_before, 200, "engine 1p alternate accesses");
    check_value(u_eng1.errors(), 0, "engine 1p alternate errors");

    for (int row = 0; row < 8; row++) u_emem1.add_stuck(row, 3, 1'b0);
    u_eng1.start(14, 50, 50, 0, 7);
    repeat (1000) @(negedge clk);
    u_eng1.stop();
    repeat (3) @(negedge clk);
    check(u_eng1.errors() > 0, "engine 1p stuck-at caught");
    $display("engine 1p: %0d mismatches counted with the stuck-at", u_eng1.errors());
  endtask

  task automatic tap_test();
    logic [1023:0] wide;
    logic [255:0] dout;
    logic [3:0] captured;
    realtime rise;
    realtime fall;

    // power-on reset leaves both controllers on IDCODE, B next to TDO
    u_tap.idle(2);
    u_tap.scan_dr(64, '0, dout);
    check_value(dout[63:0], {IDCODE_A, IDCODE_B}, "tap idcodes");

    // both in bypass
    u_tap.scan_ir_wide(8, 1024'hff, wide);
    check_value(wide[7:0], 8'h55, "tap ir capture");
    u_tap.scan_dr(8, 256'hb3, dout);
    check_value(dout[7:0], {8'hb3, 2'b00} & 8'hff, "tap bypass chain");

    // A on IDCODE, B in bypass
    u_tap.scan_ir_wide(8, 1024'h1f, wide);
    u_tap.scan_dr(33, '0, dout);
    check_value(dout[32:0], {IDCODE_A, 1'b0}, "tap mixed chain");

    // reset by TMS
    u_tap.reset_tms();
    u_tap.scan_dr(64, '0, dout);
    check_value(dout[63:0], {IDCODE_A, IDCODE_B}, "tap idcodes after tms reset");

    // a single controller seen through scan_ir
    u_tap.scan_ir_wide(8, 1024'hff, wide);
    u_tap.scan_ir(4'hf, captured);
    check_value(captured, 4'b0101, "tap scan_ir capture");
    u_tap.reset_trst();
    u_tap.scan_dr(64, '0, dout);
    check_value(dout[63:0], {IDCODE_A, IDCODE_B}, "tap idcodes after trst");

    // TRST pulse in the middle of a data scan
    u_tap.scan_ir_wide(8, 1024'hff, wide);
    @(negedge tck);
    check_value(u_tap_a.ir_q, 4'hf, "tap bypass before the pulse");
    u_tap.pulse_trst(300_000, 30_000);
    fork
      begin
        @(negedge trst_n);
        fall = $realtime;
        @(posedge trst_n);
        rise = $realtime;
      end
      u_tap.scan_dr(64, '0, dout);
    join
    @(negedge tck);
    check_value(u_tap_a.ir_q, 4'h1, "tap ir reset by the pulse");
    check(rise - fall > 29.9 && rise - fall < 30.1, "tap trst pulse width");
    u_tap.reset_tms();
    u_tap.scan_dr(64, '0, dout);
    check_value(dout[63:0], {IDCODE_A, IDCODE_B}, "tap idcodes after the pulse");

    // faster TCK
    u_tap.set_half_period(5000);
    @(posedge tck);
    @(posedge tck);
    rise = $realtime;
    @(posedge tck);
    check(($realtime - rise) > 9.9 && ($realtime - rise) < 10.1, "tap tck period");
    u_tap.scan_dr(64, '0, dout);
    check_value(dout[63:0], {IDCODE_A, IDCODE_B}, "tap idcodes at the faster tck");
    u_tap.set_half_period(10000);
  endtask

  initial begin
    rst_n = 1'b0;
    s2_re = 1'b0;
    s2_we = 1'b0;
    s2_raddr = '0;
    s2_waddr = '0;
    s2_wdata = '0;
    s1_cs = 1'b0;
    s1_we = 1'b0;
    s1_addr = '0;
    s1_wdata = '0;
    f_req = 1'b0;
    f_addr = '0;
    drop2 = 1'b0;
    drop1 = 1'b0;

    @(negedge clk);
    fault_sequence(1'b0);
    same_cycle_2p();
    fault_sequence(1'b1);

    apb_test();
    @(negedge clk);
    fuse_test();
    engine_2p_test();
    engine_1p_test();
    tap_test();

    if (failures == 0) begin
      $display("TEST models PASS");
    end else begin
      $display("TEST models FAIL: %0d checks failed", failures);
      $error("models smoke test failed");
    end
    $finish;
  end

  initial begin
    #1ms;
    $display("TEST models FAIL: watchdog");
    $error("watchdog expired");
    $finish;
  end

  `undef ON_MEM

endmodule
