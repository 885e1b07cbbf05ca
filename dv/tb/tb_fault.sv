module tb;

  import cmb_pkg::*;

`ifdef CMB_SMALL
  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
`else
  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
`endif
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned NH = CFG.num_hist;
  localparam int unsigned NS = NUM_STREAMS_MAX;
  localparam int unsigned STREAM_COUNT = num_streams(CFG);
  localparam logic [NS-1:0] ALL_STREAMS = NS'((1 << STREAM_COUNT) - 1);
  localparam int unsigned FENCE_LATENCY = 1;
  localparam int unsigned RANDOM_CYCLES = 40000;

  logic          clk;
  logic          rst_n;
  logic [NM-1:0] unrep;
  logic          fence_set_we;
  logic [NS-1:0] fence_set;
  logic          fence_clr_we;
  logic [NS-1:0] fence_clr;
  logic          mce_clr;
  logic [NS-1:0] fence;
  logic [NM-1:0] macro_fenced;
  logic          mce;
  logic [NS-1:0] job_retry;
  logic          fence_evt;

  cmb_fault #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .unrepairable_i(unrep),
      .fence_set_we_i(fence_set_we),
      .fence_set_i   (fence_set),
      .fence_clr_we_i(fence_clr_we),
      .fence_clr_i   (fence_clr),
      .mce_clr_i     (mce_clr),
      .mem_ready_i   (1'b1),
      .fence_o       (fence),
      .macro_fenced_o(macro_fenced),
      .mce_o         (mce),
      .job_retry_o   (job_retry),
      .fence_evt_o   (fence_evt)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;

  // results are one-cycle pulses, set at a negedge and dropped just after the posedge
  always @(posedge clk) begin
    #1;
    unrep = '0;
  end

  // reference model, one stage from an unrepairable result to the fence
  logic [NS-1:0] model_request;
  logic          model_table_request;
  logic [NS-1:0] model_fence;
  logic          model_table;
  logic          model_mce;
  logic [NS-1:0] model_retry;
  logic          model_evt;

  always @(posedge clk or negedge rst_n) begin
    logic [NS-1:0] set;
    logic [NS-1:0] clr;
    if (!rst_n) begin
      model_request       = '0;
      model_table_request = 1'b0;
      model_fence         = '0;
      model_table         = 1'b0;
      model_mce           = 1'b0;
      model_retry         = '0;
      model_evt           = 1'b0;
    end else begin
      model_request       = '0;
      model_table_request = 1'b0;
      for (int m = 0; m < NM; m++) begin
        if (unrep[m]) begin
          if (m < NH) begin
            model_request[m/2] = 1'b1;
          end else begin
            model_request       = ALL_STREAMS;
            model_table_request = 1'b1;
          end
        end
      end

      set         = fence_set_we ? (fence_set & ALL_STREAMS) : '0;
      clr         = fence_clr_we ? (fence_clr & ALL_STREAMS) : '0;
      model_retry = model_request & ~model_fence;
      model_evt   = (model_request != '0);
      model_mce   = (model_mce && !mce_clr) || (model_request != '0);
      model_fence = (model_fence & ~clr) | set | model_request;
      model_table = model_table_request || (model_table && clr == '0);
    end
  end

  function automatic logic [NM-1:0] model_macros();
    logic [NM-1:0] fenced;
    for (int m = 0; m < NM; m++) begin
      fenced[m] = (m < NH) ? model_fence[m/2] : model_table;
    end
    return fenced;
  endfunction

  // outputs against the model, and monitors for the directed checks
  int unsigned retry_count[NS];
  int unsigned evt_count;

  always @(negedge clk) begin
    if (rst_n) begin
      if (fence !== model_fence) begin
        $error("fence %02h, expected %02h", fence, model_fence);
        errors++;
      end
      if (macro_fenced !== model_macros()) begin
        $error("macro fences %h, expected %h", macro_fenced, model_macros());
        errors++;
      end
      if (mce !== model_mce) begin
        $error("mce %b, expected %b", mce, model_mce);
        errors++;
      end
      if (job_retry !== model_retry) begin
        $error("job retry %02h, expected %02h", job_retry, model_retry);
        errors++;
      end
      if (fence_evt !== model_evt) begin
        $error("fence event %b, expected %b", fence_evt, model_evt);
        errors++;
      end
      for (int s = 0; s < NS; s++) retry_count[s] += int'(job_retry[s]);
      evt_count += int'(fence_evt);
    end
  end

  // stimulus
  task automatic idle_inputs();
    fence_set_we = 1'b0;
    fence_set    = NS'($urandom());
    fence_clr_we = 1'b0;
    fence_clr    = NS'($urandom());
    mce_clr      = 1'b0;
  endtask

  // one unrepairable result of a macro, from the analyzer or the repair flow
  task automatic result(int m);
    unrep[m] = 1'b1;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check_reset_values("in reset");
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    clear_counts();
  endtask

  task automatic check_reset_values(string where);
    if (fence !== '0 || macro_fenced !== '0 || mce !== 1'b0 || job_retry !== '0 ||
        fence_evt !== 1'b0) begin
      $error("%s: outputs not at reset values", where);
      errors++;
    end
  endtask

  task automatic clear_counts();
    for (int s = 0; s < NS; s++) retry_count[s] = 0;
    evt_count = 0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
    idle_inputs();
  endtask

  task automatic write_set(logic [NS-1:0] value);
    @(negedge clk);
    fence_set_we = 1'b1;
    fence_set    = value;
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic write_clr(logic [NS-1:0] value);
    @(negedge clk);
    fence_clr_we = 1'b1;
    fence_clr    = value;
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic write_mce_clr();
    @(negedge clk);
    mce_clr = 1'b1;
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic expect_state(string name, logic [NS-1:0] exp_fence, logic exp_table, logic exp_mce,
                              logic [NS-1:0] exp_retries, int unsigned exp_evts);
    logic [NM-1:0] exp_macros;
    for (int m = 0; m < NM; m++) exp_macros[m] = (m < NH) ? exp_fence[m/2] : exp_table;
    if (fence !== exp_fence) begin
      $error("%s: fence %02h, expected %02h", name, fence, exp_fence);
      errors++;
    end
    if (macro_fenced !== exp_macros) begin
      $error("%s: macro fences %h, expected %h", name, macro_fenced, exp_macros);
      errors++;
    end
    if (mce !== exp_mce) begin
      $error("%s: mce %b, expected %b", name, mce, exp_mce);
      errors++;
    end
    for (int s = 0; s < NS; s++) begin
      if (retry_count[s] != int'(exp_retries[s])) begin
        $error("%s: %0d retries of stream %0d, expected %0d", name, retry_count[s], s,
               exp_retries[s]);
        errors++;
      end
    end
    if (evt_count != exp_evts) begin
      $error("%s: %0d fence events, expected %0d", name, evt_count, exp_evts);
      errors++;
    end
    clear_counts();
  endtask

  function automatic int pick_hist();
    return $urandom_range(0, NH - 1);
  endfunction

  function automatic int pick_table();
    return $urandom_range(NH, NM - 1);
  endfunction

  function automatic logic [NS-1:0] stream_bit(int h);
    return NS'(1) << (h / 2);
  endfunction

  // directed cases
  task automatic directed();
    int h;
    int other;
    int t;
    logic [NS-1:0] sw_fences;

    apply_reset();
    wait_cycles(3);
    expect_state("after reset", '0, 1'b0, 1'b0, '0, 0);

    // a history macro fences its stream in the next cycle
    h = pick_hist();
    @(negedge clk);
    result(h);
    repeat (FENCE_LATENCY - 1) begin
      @(negedge clk);
      if (fence != '0) begin
        $error("history fence before its latency");
        errors++;
      end
    end
    @(negedge clk);
    if (fence !== stream_bit(h) || job_retry !== stream_bit(h) || !fence_evt || !mce) begin
      $error("history fence: fence %02h retry %02h event %b mce %b", fence, job_retry, fence_evt,
             mce);
      errors++;
    end
    wait_cycles(20);
    expect_state("history fence", stream_bit(h), 1'b0, 1'b1, stream_bit(h), 1);

    // a clear holds until the next result, and mce stays until cleared
    write_clr(stream_bit(h));
    wait_cycles(20);
    expect_state("cleared, result kept", '0, 1'b0, 1'b1, '0, 0);
    write_mce_clr();
    wait_cycles(2);
    expect_state("mce cleared", '0, 1'b0, 1'b0, '0, 0);

    // every new result fences again
    @(negedge clk);
    result(h);
    wait_cycles(5);
    expect_state("second result", stream_bit(h), 1'b0, 1'b1, stream_bit(h), 1);
    write_clr(stream_bit(h));
    write_mce_clr();
    @(negedge clk);
    result(h);
    wait_cycles(5);
    expect_state("third result", stream_bit(h), 1'b0, 1'b1, stream_bit(h), 1);

    // one result is one event, whatever software clears after it
    for (int offset = 0; offset < 4; offset++) begin
      write_clr('1);
      write_mce_clr();
      clear_counts();
      @(negedge clk);
      result(h);
      repeat (offset) @(negedge clk);
      fence_clr_we = 1'b1;
      fence_clr    = stream_bit(h);
      mce_clr      = 1'b1;
      @(negedge clk);
      idle_inputs();
      wait_cycles(5);
      if (evt_count != 1) begin
        $error("clear %0d cycles after a result: %0d fence events", offset, evt_count);
        errors++;
      end
      if (offset >= FENCE_LATENCY && (mce || fence != '0)) begin
        $error("clear %0d cycles after a result: fence %02h mce %b raised again", offset, fence,
               mce);
        errors++;
      end
    end

    // the other bank of a fenced stream raises mce without a retry
    write_clr('1);
    write_mce_clr();
    @(negedge clk);
    result(h);
    wait_cycles(5);
    clear_counts();
    if (NH > 1) begin
      other = h ^ 1;
      if (other >= NH) other = h - 1;
      write_mce_clr();
      @(negedge clk);
      result(other);
      wait_cycles(5);
      expect_state("second bank", stream_bit(h) | stream_bit(other), 1'b0, 1'b1, stream_bit(other
                   ) & ~stream_bit(h), 1);
    end

    // no result, no fence
    write_clr('1);
    write_mce_clr();
    wait_cycles(20);
    expect_state("no result", '0, 1'b0, 1'b0, '0, 0);

    // software fences carry no retry, event or mce, and only existing streams take them
    sw_fences = NS'($urandom()) | NS'(1);
    write_set(sw_fences);
    wait_cycles(5);
    expect_state("software fence", sw_fences & ALL_STREAMS, 1'b0, 1'b0, '0, 0);
    write_clr('1);
    wait_cycles(2);
    expect_state("software clear", '0, 1'b0, 1'b0, '0, 0);
    write_set('1);
    wait_cycles(2);
    expect_state("software fence of all", ALL_STREAMS, 1'b0, 1'b0, '0, 0);
    write_clr('1);

    // a table macro fences every stream and its own class
    if (NM > NH) begin
      wait_cycles(3);
      h = pick_hist();
      write_set(stream_bit(h));
      clear_counts();
      t = pick_table();
      @(negedge clk);
      result(t);
      wait_cycles(5);
      expect_state("table fence", ALL_STREAMS, 1'b1, 1'b1, ALL_STREAMS & ~stream_bit(h), 1);

      // the next result of a table macro after a clear fences every stream again
      write_clr(ALL_STREAMS);
      write_mce_clr();
      wait_cycles(2);
      expect_state("table fence cleared by software", '0, 1'b0, 1'b0, '0, 0);
      @(negedge clk);
      result(t);
      wait_cycles(5);
      expect_state("table result again", ALL_STREAMS, 1'b1, 1'b1, ALL_STREAMS, 1);

      // one table result with clears in the cycles after it
      for (int offset = 0; offset < 4; offset++) begin
        write_clr(ALL_STREAMS);
        write_mce_clr();
        clear_counts();
        @(negedge clk);
        result(t);
        repeat (offset) @(negedge clk);
        fence_clr_we = 1'b1;
        fence_clr    = ALL_STREAMS;
        mce_clr      = 1'b1;
        @(negedge clk);
        idle_inputs();
        wait_cycles(5);
        if (evt_count != 1) begin
          $error("clear %0d cycles after a table result: %0d fence events", offset, evt_count);
          errors++;
        end
        if (offset >= FENCE_LATENCY && (mce || fence != '0 || macro_fenced != '0)) begin
          $error("clear %0d cycles after a table result: fence %02h mce %b raised again", offset,
                 fence, mce);
          errors++;
        end
      end
      write_clr(ALL_STREAMS);
      write_mce_clr();
      @(negedge clk);
      result(t);
      wait_cycles(5);
      write_set(stream_bit(h));
      clear_counts();

      // software fences of every stream do not fence the tables
      write_clr(stream_bit(h));
      wait_cycles(2);
      expect_state("table fence cleared", ALL_STREAMS & ~stream_bit(h), 1'b0, 1'b1, '0, 0);
      write_set(ALL_STREAMS);
      wait_cycles(2);
      expect_state("all streams by software", ALL_STREAMS, 1'b0, 1'b1, '0, 0);
      write_clr('1);
      write_mce_clr();
      wait_cycles(2);
      expect_state("all cleared", '0, 1'b0, 1'b0, '0, 0);
    end

    // two streams in one cycle give one event
    if (STREAM_COUNT > 1) begin
      wait_cycles(3);
      h = pick_hist();
      other = (h + 2 + 2 * $urandom_range(0, STREAM_COUNT - 2)) % (2 * STREAM_COUNT);
      if (other >= NH) other = other - 2;
      @(negedge clk);
      result(h);
      result(other);
      wait_cycles(5);
      expect_state("two streams", stream_bit(h) | stream_bit(other), 1'b0, 1'b1, stream_bit(h
                   ) | stream_bit(other), 1);
    end

    // a fence from the block wins over a clear in the same cycle
    apply_reset();
    h = pick_hist();
    write_set(stream_bit(h));
    @(negedge clk);
    result(h);
    fence_clr_we = 1'b1;
    fence_clr    = stream_bit(h);
    mce_clr      = 1'b1;
    @(negedge clk);
    idle_inputs();
    wait_cycles(3);
    expect_state("fence over clear", stream_bit(h), 1'b0, 1'b1, '0, 1);

    // reset drops every fence at once
    @(negedge clk);
    #2 rst_n = 1'b0;
    #1 check_reset_values("asynchronous reset");
    @(negedge clk);
    rst_n = 1'b1;
    clear_counts();
    wait_cycles(3);
    expect_state("after reset", '0, 1'b0, 1'b0, '0, 0);
  endtask

  // random traffic against the model
  int unsigned random_fences;
  int unsigned random_table_fences;
  int unsigned random_resets;

  always @(negedge clk) begin
    if (rst_n && fence_evt) random_fences++;
    if (rst_n && fence_evt && model_table) random_table_fences++;
  end

  task automatic random_traffic();
    int roll;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      @(negedge clk);
      idle_inputs();
      for (int m = 0; m < NM; m++) begin
        roll = $urandom_range(0, 999);
        if (roll < 12) result(m);
      end
      roll = $urandom_range(0, 99);
      if (roll < 4) begin
        fence_set_we = 1'b1;
      end else if (roll < 12) begin
        fence_clr_we = 1'b1;
      end
      mce_clr = ($urandom_range(0, 99) < 5);
      if ($urandom_range(0, 2999) == 0) begin
        #($urandom_range(1, 9));
        rst_n = 1'b0;
        #1 check_reset_values("random reset");
        random_resets++;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    idle_inputs();
  endtask

  // a random start: inputs and state are random until the first reset
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n               = 1'b1;
    unrep               = NM'($urandom());
    fence_set_we        = 1'($urandom());
    fence_set           = NS'($urandom());
    fence_clr_we        = 1'($urandom());
    fence_clr           = NS'($urandom());
    mce_clr             = 1'($urandom());
    random_fences       = 0;
    random_table_fences = 0;
    random_resets       = 0;
    clear_counts();
    #3 rst_n = 1'b0;
    #1 check_reset_values("first reset");

    directed();
    $display("tb_fault: directed cases done, %0d errors", errors);

    apply_reset();
    random_traffic();
    $display("tb_fault: %0d random cycles, %0d block fences, %0d of them by tables, %0d resets",
             RANDOM_CYCLES, random_fences, random_table_fences, random_resets);
    if (random_fences < 100) begin
      $error("too few block fences in the random phase");
      errors++;
    end
    if (NM > NH && random_table_fences < 10) begin
      $error("too few table fences in the random phase");
      errors++;
    end

    if (errors == 0) $display("tb_fault: PASS");
    else $display("tb_fault: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #50ms;
    $error("watchdog");
    $finish;
  end

endmodule
