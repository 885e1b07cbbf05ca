`define MISMATCH(text) \
  begin \
    $display("tb_hub_serve: mismatch at cycle %0d: %s", cycle, text); \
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
  localparam int unsigned USERS = 4;
  localparam int unsigned ANSWER_BOUND = 12;
  localparam int unsigned GRANT_BOUND = 9;

  logic clk;
  logic rst_n;
  int errors;
  int seed;
  int cycle;

  cmb_hub_store_req_t [USERS-1:0] store_req;
  logic [USERS-1:0] store_gnt;
  cmb_hub_store_rsp_t [USERS-1:0] store_rsp;
  logic [NWORD-1:0] dirty;
  logic [NWORD-1:0] held;

  logic ready;
  logic [NENG-1:0] eng_rst_n;
  logic [NENG-1:0] fuse_req;
  logic [NENG-1:0][MACRO_IDX_W-1:0] fuse_addr;
  logic [NENG-1:0] fuse_ack;
  logic [NENG-1:0][31:0] fuse_data;
  logic [NENG-1:0] fuse_err;
  logic parity_err;

  initial clk = 1'b0;
  always #5 clk = ~clk;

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

  cmb_hub_serve #(
      .CFG(CFG),
      .store_req_t(cmb_hub_store_req_t),
      .store_rsp_t(cmb_hub_store_rsp_t)
  ) u_serve (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ready_i     (ready),
      .eng_rst_ni  (eng_rst_n),
      .fuse_req_i  (fuse_req),
      .fuse_addr_i (fuse_addr),
      .fuse_ack_o  (fuse_ack),
      .fuse_data_o (fuse_data),
      .fuse_err_o  (fuse_err),
      .store_req_o (store_req[0]),
      .store_gnt_i (store_gnt[0]),
      .store_rsp_i (store_rsp[0]),
      .parity_err_o(parity_err)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // reference contents of the store
  logic [31:0] word[NWORD];
  bit corrupt[NWORD];
  bit served[NWORD];

  task automatic fill_store();
    for (int w = 0; w < NWORD; w++) begin
      logic [33:0] raw;
      word[w] = $urandom();
      corrupt[w] = ($urandom_range(9) == 0);
      raw = {^word[w][31:16], ^word[w][15:0], word[w]};
      if (corrupt[w]) begin
        raw[$urandom_range(33)] ^= 1'b1;
      end
      `STORE_MEM[w] = raw;
    end
  endtask

  // engines in the memory BIST's fuse port protocol
  bit burst;
  bit measure;
  bit go;
  bit engines_on;
  int ready_since;
  int worst_answer;
  int answers;
  int err_answers;
  int cuts;
  int rise[NENG];
  int pace;

  always @(posedge clk) begin
    if (ready && ready_since < 0) begin
      ready_since <= cycle + 1;
    end else if (!ready) begin
      ready_since <= -1;
    end
  end

  for (genvar e = 0; e < NENG; e++) begin : g_eng
    int gap;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fuse_req[e]  <= 1'b0;
        fuse_addr[e] <= '0;
        gap = 0;
      end else if (!eng_rst_n[e]) begin
        fuse_req[e] <= 1'b0;
        gap = 0;
      end else if (fuse_req[e]) begin
        if (fuse_ack[e]) begin
          int w;
          int seen;
          bit bad;
          seen = (rise[e] > ready_since) ? rise[e] : ready_since;
          w = e * MACROS + int'(fuse_addr[e]);
          bad = (fuse_addr[e] >= MACROS) || corrupt[w];
          if (fuse_err[e] != bad || fuse_data[e] != (bad ? 32'd0 : word[w])) begin
            `MISMATCH($sformatf(
                      "engine %0d macro %0d answered %h err %b",
                      e,
                      fuse_addr[e],
                      fuse_data[e],
                      fuse_err[e]
                      ));
          end
          if (fuse_addr[e] < MACROS && cycle - rise[e] < 2) begin
            `MISMATCH($sformatf(
                      "engine %0d answered %0d cycles after its request", e, cycle - rise[e]));
          end
          if (!ready) begin
            `MISMATCH($sformatf("engine %0d answered while the store was not ready", e));
          end
          if ((burst || measure) && cycle - seen + 1 > worst_answer) begin
            worst_answer = cycle - seen + 1;
          end
          answers++;
          err_answers += int'(bad);
          fuse_req[e] <= 1'b0;
          gap = burst ? 0 : $urandom_range(pace);
        end
      end else if (burst ? go : (engines_on && gap == 0)) begin
        fuse_req[e] <= 1'b1;
        fuse_addr[e] <= ($urandom_range(
            4
        ) == 0) ? MACRO_IDX_W'($urandom_range(
            31, 24
        )) : MACRO_IDX_W'($urandom_range(
            MACROS - 1
        ));
        rise[e] <= cycle + 1;
      end else if (gap > 0) begin
        gap--;
      end
    end

    // an answer only to a request
    always @(posedge clk) begin
      if (rst_n && fuse_ack[e] && !fuse_req[e]) begin
        `MISMATCH($sformatf("engine %0d acknowledged without a request", e));
      end
    end
  end

  // other store users reading at random
  int user_gap_max;
  logic [USERS-1:0] users_on;
  int worst_grant;
  int user_grants;

  for (genvar u = 1; u < USERS; u++) begin : g_user
    int gap;
    int since;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_req[u] <= '0;
        gap = 0;
      end else if (store_req[u].valid) begin
        if (store_gnt[u]) begin
          if (cycle - since + 1 > worst_grant) begin
            worst_grant = cycle - since + 1;
          end
          user_grants++;
          store_req[u] <= '0;
          gap = $urandom_range(user_gap_max);
        end
      end else if (users_on[u] && gap == 0) begin
        store_req[u].valid <= 1'b1;
        store_req[u].addr  <= STORE_ADDR_W'($urandom_range(NWORD - 1));
        since = cycle + 1;
      end else if (gap > 0) begin
        gap--;
      end
    end
  end

  // server reads seen at the store, for HELD and PARITY_ERR
  int perr_reads;
  int perr_events;
  always @(posedge clk) begin
    if (rst_n && store_gnt[0]) begin
      served[store_req[0].addr] = 1'b1;
      perr_reads += int'(corrupt[store_req[0].addr]);
    end
    if (rst_n && parity_err) begin
      perr_events++;
    end
  end

  task automatic check_held();
    for (int w = 0; w < NWORD; w++) begin
      if (served[w] && held[w] != corrupt[w]) begin
        `MISMATCH($sformatf("HELD of word %0d is %b after serving", w, held[w]));
      end
      if (!served[w] && held[w]) begin
        `MISMATCH($sformatf("HELD of word %0d set without a read", w));
      end
    end
  endtask

  // all engines at once, rounds of bursts
  task automatic bursts(int rounds, string what);
    int first_answer;
    burst = 1'b1;
    repeat (40) @(negedge clk);
    worst_answer = 0;
    worst_grant  = 0;
    for (int r = 0; r < rounds; r++) begin
      first_answer = answers;
      @(negedge clk);
      go = 1'b1;
      @(negedge clk);
      go = 1'b0;
      repeat (40) @(negedge clk);
      if (answers - first_answer != NENG) begin
        `MISMATCH($sformatf("%s: %0d answers to a burst of %0d", what, answers - first_answer, NENG
                  ));
      end
    end
    burst = 1'b0;
    $display("tb_hub_serve: %s: worst answer %0d cycles, worst other grant %0d cycles", what,
             worst_answer, worst_grant);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    ready = 1'b0;
    eng_rst_n = '0;
    burst = 1'b0;
    measure = 1'b0;
    go = 1'b0;
    engines_on = 1'b1;
    pace = 6;
    users_on = '0;
    user_gap_max = 8;
    worst_answer = 0;
    worst_grant = 0;
    answers = 0;
    err_answers = 0;
    user_grants = 0;
    perr_reads = 0;
    perr_events = 0;
    ready_since = -1;
    for (int w = 0; w < NWORD; w++) begin
      served[w] = 1'b0;
    end
    fill_store();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    eng_rst_n = '1;

    // requests wait for the store
    repeat (20) @(negedge clk);
    if (answers != 0) begin
      `MISMATCH("answers first_answer the store was ready");
    end
    ready = 1'b1;
    repeat (60) @(negedge clk);

    // bound with the server alone, then with the other users at a collector's pace and
    // requesting back to back
    bursts(20, "alone");
    if (worst_answer > ANSWER_BOUND) begin
      `MISMATCH($sformatf("answer took %0d cycles", worst_answer));
    end
    users_on = 4'b1100;
    user_gap_max = 8;
    bursts(100, "collector and window every few cycles");
    if (worst_answer > ANSWER_BOUND) begin
      `MISMATCH($sformatf("answer took %0d cycles", worst_answer));
    end
    user_gap_max = 0;
    bursts(100, "collector and window back to back");
    if (worst_answer > ANSWER_BOUND) begin
      `MISMATCH($sformatf("answer took %0d cycles", worst_answer));
    end
    // the fuse controller and the collector never run together, so this one is only measured
    users_on = 4'b1110;
    bursts(40, "three users back to back");
    user_gap_max = 8;

    // every engine asking again as soon as it may
    users_on = '0;
    pace = 0;
    repeat (20) @(negedge clk);
    worst_answer = 0;
    measure = 1'b1;
    repeat (2000) @(negedge clk);
    measure = 1'b0;
    $display("tb_hub_serve: engines asking back to back: worst answer %0d cycles", worst_answer);
    if (worst_answer > ANSWER_BOUND) begin
      `MISMATCH($sformatf("answer took %0d cycles", worst_answer));
    end
    pace = 6;

    // random traffic with engine resets and ready drops
    for (int i = 0; i < 4000; i++) begin
      @(negedge clk);
      for (int e = 0; e < NENG; e++) begin
        if (eng_rst_n[e] && $urandom_range(99) == 0) begin
          eng_rst_n[e] = 1'b0;
          cuts++;
        end else if (!eng_rst_n[e] && $urandom_range(2) == 0) begin
          eng_rst_n[e] = 1'b1;
        end
      end
      if (ready && $urandom_range(499) == 0) begin
        ready = 1'b0;
      end else if (!ready && $urandom_range(19) == 0) begin
        ready = 1'b1;
      end
    end
    eng_rst_n = '1;
    ready = 1'b1;
    users_on = '0;
    engines_on = 1'b0;
    repeat (50) @(negedge clk);
    check_held();
    if (perr_events != perr_reads) begin
      `MISMATCH($sformatf(
                "%0d PARITY_ERR events for %0d reads of bad words", perr_events, perr_reads));
    end
    if (worst_grant > GRANT_BOUND) begin
      `MISMATCH($sformatf("a user other than the server waited %0d cycles", worst_grant));
    end
    $display("tb_hub_serve: %0d answers (%0d with an error), %0d engine resets, %0d other grants",
             answers, err_answers, cuts, user_grants);
    if (errors == 0) begin
      $display("tb_hub_serve: PASS");
    end else begin
      $display("tb_hub_serve: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
