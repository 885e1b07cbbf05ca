module cmb_eng_2p_model #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned W = 72,
    parameter int unsigned AW = 11
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic          re_o,
    output logic [AW-1:0] raddr_o,
    input  logic [ W-1:0] rdata_i,
    output logic          we_o,
    output logic [AW-1:0] waddr_o,
    output logic [ W-1:0] wdata_o
);

  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned RANDOM_WORDS = (W + 31) / 32;

  logic [W-1:0] shadow[DEPTH];
  bit written[DEPTH];

  bit running;
  bit alternate;
  bit expect_dropped;
  bit phase;
  int unsigned read_percent;
  int unsigned write_percent;
  int unsigned row_lo;
  int unsigned row_hi;
  int unsigned write_lo;
  int unsigned write_hi;
  int unsigned random_state = 32'h2545_f491;

  // Under a fence that changes while the traffic runs, the testbench gives the
  // collar's state each cycle and whether the write of the cycle reached the macro.
  typedef enum int {
    FENCE_SERVED,
    FENCE_EITHER,
    FENCE_DROPPED
  } fence_state_e;
  bit follow;
  fence_state_e fence_state;
  bit write_landed;

  // sequential fill or read of a row range
  typedef enum int {
    SCAN_NONE,
    SCAN_FILL,
    SCAN_READ
  } scan_e;
  scan_e scan_mode;
  int unsigned scan_row;
  int unsigned scan_hi;

  bit check_pending;
  bit check_either;
  int unsigned check_row;
  logic [W-1:0] check_expected;

  int unsigned num_errors;
  int unsigned num_checked;
  int unsigned num_writes;

  initial begin
    re_o = '0;
    raddr_o = '0;
    we_o = '0;
    waddr_o = '0;
    wdata_o = '0;
  end

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic logic [W-1:0] random_word();
    logic [W-1:0] word;
    for (int i = 0; i < RANDOM_WORDS; i++) word = W'({word, next_random()});
    return word;
  endfunction

  function automatic logic [AW-1:0] random_row();
    return AW'(row_lo + next_random() % (row_hi - row_lo + 1));
  endfunction

  function automatic logic [AW-1:0] random_write_row();
    return AW'(write_lo + next_random() % (write_hi - write_lo + 1));
  endfunction

  // controls
  function automatic void start(int seed, int read_pct, int write_pct, int lo, int hi);
    if (lo < 0 || hi < lo || hi >= DEPTH) begin
      $error("%m: row range %0d..%0d is not valid", lo, hi);
      return;
    end
    if (read_pct < 0 || write_pct < 0 || read_pct > 100 || write_pct > 100) begin
      $error("%m: percentages %0d and %0d are not valid", read_pct, write_pct);
      return;
    end
    random_state = seed * 32'h9e37_79b9 ^ 32'h2545_f491;
    if (random_state == 0) random_state = 32'h2545_f491;
    read_percent = read_pct;
    write_percent = write_pct;
    row_lo = lo;
    row_hi = hi;
    write_lo = lo;
    write_hi = hi;
    follow = 1'b0;
    phase = 1'b0;
    running = 1'b1;
  endfunction

  // writes kept to a range of their own, and a collar fence that may change
  function automatic void set_write_range(int lo, int hi, bit follow_fence);
    if (lo < 0 || hi < lo || hi >= DEPTH) begin
      $error("%m: write range %0d..%0d is not valid", lo, hi);
      return;
    end
    write_lo = lo;
    write_hi = hi;
    follow   = follow_fence;
  endfunction

  function automatic void set_fence_state(bit dropped, bit either);
    fence_state = dropped ? FENCE_DROPPED : either ? FENCE_EITHER : FENCE_SERVED;
  endfunction

  function automatic void set_shadow(int row, logic [W-1:0] value);
    shadow[row]  = value;
    written[row] = 1'b1;
  endfunction

  function automatic void stop();
    running = 1'b0;
  endfunction

  function automatic void start_scan(bit fill, int seed, int lo, int hi);
    if (lo < 0 || hi < lo || hi >= DEPTH || running) begin
      $error("%m: scan of rows %0d..%0d is not valid", lo, hi);
      return;
    end
    if (fill) random_state = seed * 32'h9e37_79b9 ^ 32'h1b87_3593;
    if (random_state == 0) random_state = 32'h2545_f491;
    scan_mode = fill ? SCAN_FILL : SCAN_READ;
    scan_row  = lo;
    scan_hi   = hi;
  endfunction

  function automatic bit scanning();
    return scan_mode != SCAN_NONE || check_pending;
  endfunction

  function automatic void set_pattern_alternate(bit on);
    alternate = on;
  endfunction

  function automatic void set_expect_dropped(bit on);
    expect_dropped = on;
  endfunction

  function automatic void clear_shadow();
    for (int row = 0; row < DEPTH; row++) written[row] = 1'b0;
  endfunction

  function automatic int unsigned errors();
    return num_errors;
  endfunction

  function automatic int unsigned reads_checked();
    return num_checked;
  endfunction

  function automatic int unsigned writes_done();
    return num_writes;
  endfunction

  function automatic void cancel_check();
    check_pending = 1'b0;
  endfunction

  function automatic void check_read();
    if (!check_pending) return;
    check_pending = 1'b0;
    num_checked++;
    if (rdata_i !== check_expected && !(check_either && rdata_i === '0)) begin
      num_errors++;
      if (num_errors <= MAX_REPORTS) begin
        $display("%m: read mismatch at %0t row %0d expected %h seen %h", $time, check_row,
                 check_expected, rdata_i);
      end
    end
  endfunction

  // The expectation is taken before the write of the same cycle updates the
  // shadow, which gives the old data of a same-row read and write.
  function automatic void note_issue();
    bit dropped;
    bit either;
    dropped = expect_dropped || (follow && fence_state == FENCE_DROPPED);
    either  = follow && fence_state == FENCE_EITHER;
    if (re_o === 1'b1) begin
      check_row = int'(raddr_o);
      check_either = either;
      if (dropped) begin
        check_pending  = 1'b1;
        check_expected = '0;
      end else if (written[raddr_o]) begin
        check_pending  = 1'b1;
        check_expected = shadow[raddr_o];
      end
    end
    if (we_o === 1'b1) begin
      num_writes++;
      if (follow ? fence_state == FENCE_SERVED || write_landed : !expect_dropped) begin
        shadow[waddr_o]  = wdata_o;
        written[waddr_o] = 1'b1;
      end
    end
  endfunction

  function automatic void plan_next();
    phase = !phase;
    if (running) begin
      if (alternate) begin
        re_o <= phase && read_percent != 0;
        we_o <= phase && write_percent != 0;
      end else begin
        re_o <= next_random() % 100 < read_percent;
        we_o <= next_random() % 100 < write_percent;
      end
      raddr_o <= random_row();
      waddr_o <= random_write_row();
      wdata_o <= random_word();
    end else if (scan_mode != SCAN_NONE && scan_row <= scan_hi) begin
      re_o <= scan_mode == SCAN_READ;
      we_o <= scan_mode == SCAN_FILL;
      raddr_o <= AW'(scan_row);
      waddr_o <= AW'(scan_row);
      wdata_o <= random_word();
      scan_row++;
    end else begin
      scan_mode = SCAN_NONE;
      re_o <= 1'b0;
      we_o <= 1'b0;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      re_o <= 1'b0;
      raddr_o <= '0;
      we_o <= 1'b0;
      waddr_o <= '0;
      wdata_o <= '0;
      cancel_check();
    end else begin
      check_read();
      note_issue();
      plan_next();
    end
  end

endmodule
