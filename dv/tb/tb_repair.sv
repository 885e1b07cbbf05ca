module tb;

  import cmb_pkg::*;

`ifdef CMB_SMALL
  localparam cmb_cfg_t CFG = CMB_CFG_SMALL;
`else
  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
`endif
  localparam int unsigned NM = num_macros(CFG);
  localparam int unsigned MAX_LATENCY = 12;

  logic clk;
  logic rst_n;
  logic fuse_req;
  logic [4:0] fuse_addr;
  logic fuse_ack;
  logic [31:0] fuse_data;
  logic fuse_err;
  cmb_remap_t [NM-1:0] remap;
  logic busy;
  logic done;
  logic [NM-1:0] fuse_err_flags;
  logic fuse_err_evt;

  cmb_repair #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fuse_req_o    (fuse_req),
      .fuse_addr_o   (fuse_addr),
      .fuse_ack_i    (fuse_ack),
      .fuse_data_i   (fuse_data),
      .fuse_err_i    (fuse_err),
      .remap_o       (remap),
      .busy_o        (busy),
      .done_o        (done),
      .fuse_err_o    (fuse_err_flags),
      .fuse_err_evt_o(fuse_err_evt)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;

  // fuse box contents and expected results
  logic [31:0] fuse_word[NM];
  logic fuse_bad[NM];
  logic [31:0] expected_remap[NM];
  logic expected_drop[NM];
  int unsigned latency_min;
  int unsigned latency_max;

  // reference reading of the fuse word rules
  function automatic void expect_word(input int unsigned m);
    logic [31:0] w;
    logic [31:0] r;
    logic drop;
    int unsigned depth;
    int unsigned width;
    w     = fuse_word[m];
    depth = macro_depth(CFG, m);
    width = macro_width(CFG, m);
    r     = 32'h0;
    drop  = 1'b0;
    if (fuse_bad[m]) begin
      drop = 1'b1;
    end else begin
      if (w[31]) begin
        if (int'(w[30:20]) < int'(depth)) r[31:20] = w[31:20];
        else drop = 1'b1;
      end
      if (w[19]) begin
        if (int'(w[18:8]) >= int'(depth)) drop = 1'b1;
        else if (w[31] && w[18:8] == w[30:20]) drop = 1'b1;
        else r[19:8] = w[19:8];
      end
      if (w[7]) begin
        if (int'(w[6:0]) > int'(width)) drop = 1'b1;
        else r[7:0] = w[7:0];
      end
    end
    expected_remap[m] = r;
    expected_drop[m]  = drop;
  endfunction

  function automatic logic [10:0] pick_row(input int unsigned depth);
    int unsigned roll;
    roll = $urandom_range(0, 9);
    if (roll == 0 && depth < 2048) return 11'($urandom_range(depth, 2047));
    if (roll == 1 && depth < 2048) return 11'(depth);
    if (roll == 2) return 11'(depth - 1);
    if (roll == 3) return 11'h0;
    return 11'($urandom_range(0, depth - 1));
  endfunction

  function automatic logic [6:0] pick_col(input int unsigned width);
    int unsigned roll;
    roll = $urandom_range(0, 9);
    if (roll == 0) return 7'($urandom_range(width + 1, 127));
    if (roll == 1) return 7'(width + 1);
    if (roll == 2) return 7'(width);
    return 7'($urandom_range(0, width));
  endfunction

  // random word, biased toward the boundaries of each check
  function automatic logic [31:0] random_word(input int unsigned m, input int unsigned err_pct);
    logic [31:0] w;
    int unsigned depth;
    int unsigned width;
    depth       = macro_depth(CFG, m);
    width       = macro_width(CFG, m);
    w           = $urandom();
    w[31]       = ($urandom_range(0, 2) != 0);
    w[30:20]    = pick_row(depth);
    w[19]       = ($urandom_range(0, 2) != 0);
    w[18:8]     = ($urandom_range(0, 4) == 0) ? w[30:20] : pick_row(depth);
    w[7]        = ($urandom_range(0, 2) != 0);
    w[6:0]      = pick_col(width);
    fuse_bad[m] = ($urandom_range(0, 99) < err_pct);
    return w;
  endfunction

  // fuse box with variable latency
  function automatic logic [31:0] box_word(input logic [4:0] addr);
    for (int unsigned m = 0; m < NM; m++) if (32'(addr) == m) return fuse_word[m];
    return 32'hdead_beef;
  endfunction

  function automatic logic box_bad(input logic [4:0] addr);
    for (int unsigned m = 0; m < NM; m++) if (32'(addr) == m) return fuse_bad[m];
    return 1'b1;
  endfunction

  int unsigned box_wait;
  logic box_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      box_pending <= 1'b0;
      box_wait    <= 0;
      fuse_ack    <= 1'b0;
      fuse_err    <= 1'b0;
      fuse_data   <= $urandom();
    end else begin
      fuse_ack  <= 1'b0;
      fuse_err  <= 1'($urandom());
      fuse_data <= $urandom();
      if (fuse_ack) begin
        box_pending <= 1'b0;
      end else if (fuse_req && !box_pending) begin
        int unsigned latency;
        latency = $urandom_range(latency_min, latency_max);
        box_pending <= 1'b1;
        box_wait    <= latency - 1;
        if (latency == 1) begin
          fuse_ack  <= 1'b1;
          fuse_data <= box_word(fuse_addr);
          fuse_err  <= box_bad(fuse_addr);
        end
      end else if (box_pending && box_wait != 0) begin
        box_wait <= box_wait - 1;
        if (box_wait == 1) begin
          fuse_ack  <= 1'b1;
          fuse_data <= box_word(fuse_addr);
          fuse_err  <= box_bad(fuse_addr);
        end
      end
    end
  end

  // protocol and event monitor
  int unsigned next_addr;
  int unsigned evt_count;
  int unsigned evt_index;
  int unsigned cycles;
  logic req_prev;
  logic ack_prev;
  logic [4:0] addr_prev;
  logic [NM-1:0] err_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_addr <= 0;
      evt_count <= 0;
      evt_index <= 0;
      cycles    <= 0;
      req_prev  <= 1'b0;
      ack_prev  <= 1'b0;
      addr_prev <= '0;
      err_prev  <= '0;
    end else begin
      cycles    <= cycles + 1;
      req_prev  <= fuse_req;
      ack_prev  <= fuse_ack;
      addr_prev <= fuse_addr;
      err_prev  <= fuse_err_flags;

      if (busy == done) begin
        $error("busy %0b and done %0b disagree", busy, done);
        errors++;
      end
      if (fuse_req && done) begin
        $error("fuse request after the load is done");
        errors++;
      end
      if (fuse_ack && !fuse_req) begin
        $error("box acknowledged without a request");
        errors++;
      end
      if (req_prev && !ack_prev && !fuse_req) begin
        $error("request withdrawn before its acknowledge");
        errors++;
      end
      if (req_prev && !ack_prev && fuse_req && fuse_addr != addr_prev) begin
        $error("fuse address changed while requested");
        errors++;
      end
      if (fuse_req && !req_prev && 32'(fuse_addr) != next_addr) begin
        $error("request for macro %0d, expected %0d", fuse_addr, next_addr);
        errors++;
      end
      if (fuse_req && fuse_ack) next_addr <= next_addr + 1;

      if ((err_prev & ~fuse_err_flags) != '0) begin
        $error("fuse error flag cleared without reset");
        errors++;
      end

      // one event per dropped word, in macro order, with its flag
      if (fuse_err_evt) begin
        int unsigned k;
        k = evt_index;
        while (k < NM && !expected_drop[k]) k++;
        if (k >= NM) begin
          $error("unexpected fuse error event");
          errors++;
        end else if (!fuse_err_flags[k]) begin
          $error("event for macro %0d without its flag", k);
          errors++;
        end
        evt_index <= k + 1;
        evt_count <= evt_count + 1;
      end
    end
  end

  task automatic apply_reset();
    rst_n = 1'b0;
    for (int unsigned m = 0; m < NM; m++) expect_word(m);
    repeat (3) @(posedge clk);
    if (fuse_req || done || remap != '0 || fuse_err_flags != '0 || fuse_err_evt) begin
      $error("outputs not at reset values during reset");
      errors++;
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_load(input string name);
    int unsigned bound;
    int unsigned drops;
    bound = 0;
    while (!done) begin
      @(posedge clk);
      bound++;
      if (bound > NM * (latency_max + 4) + 8) begin
        $error("%s: fuse load did not finish", name);
        errors++;
        return;
      end
    end
    repeat (2) @(posedge clk);
    drops = 0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (32'(remap[m]) != expected_remap[m]) begin
        $error("%s: macro %0d remap %08h, expected %08h (word %08h, err %0b)", name, m, remap[m],
               expected_remap[m], fuse_word[m], fuse_bad[m]);
        errors++;
      end
      if (fuse_err_flags[m] != expected_drop[m]) begin
        $error("%s: macro %0d fuse error %0b, expected %0b", name, m, fuse_err_flags[m],
               expected_drop[m]);
        errors++;
      end
      if (expected_drop[m]) drops++;
    end
    if (evt_count != drops) begin
      $error("%s: %0d fuse error events, expected %0d", name, evt_count, drops);
      errors++;
    end
    if (next_addr != NM) begin
      $error("%s: %0d words read, expected %0d", name, next_addr, NM);
      errors++;
    end
    $display("%s: %0d macros, %0d dropped, %0d cycles", name, NM, drops, cycles);
  endtask

  // directed word for the boundary list below
  function automatic logic [31:0] make_word(input logic v0, input int unsigned r0, input logic v1,
                                            input int unsigned r1, input logic vc,
                                            input int unsigned c);
    return {v0, 11'(r0), v1, 11'(r1), vc, 7'(c)};
  endfunction

  initial begin
    rst_n       = 1'b0;
    latency_min = 1;
    latency_max = 1;
    for (int unsigned m = 0; m < NM; m++) begin
      fuse_word[m] = '0;
      fuse_bad[m]  = 1'b0;
    end

    // blank fuses
    apply_reset();
    check_load("blank");

    // clean words at the shortest latency
    for (int unsigned m = 0; m < NM; m++) begin
      int unsigned depth;
      int unsigned width;
      depth = macro_depth(CFG, m);
      width = macro_width(CFG, m);
      fuse_word[m] = make_word(
          1'b1,
          $urandom_range(
              0, depth / 2 - 1
          ),
          1'b1,
          $urandom_range(
              depth / 2, depth - 1
          ),
          1'b1,
          $urandom_range(
              0, width)
      );
      fuse_bad[m] = 1'b0;
    end
    apply_reset();
    check_load("clean");

    // boundaries of each check, cycled over the macros
    for (int unsigned m = 0; m < NM; m++) begin
      int unsigned depth;
      int unsigned width;
      depth = macro_depth(CFG, m);
      width = macro_width(CFG, m);
      fuse_bad[m] = 1'b0;
      case (m % 10)
        0: fuse_word[m] = make_word(1'b1, depth - 1, 1'b1, 0, 1'b1, width);
        1: fuse_word[m] = make_word(1'b1, depth % 2048, 1'b0, 0, 1'b1, width + 1);
        2: fuse_word[m] = make_word(1'b1, 5, 1'b1, 5, 1'b0, 0);
        3: fuse_word[m] = make_word(1'b0, 5, 1'b1, 5, 1'b0, 127);
        4: fuse_word[m] = make_word(1'b1, 2047, 1'b1, 2047, 1'b1, 0);
        5: fuse_word[m] = make_word(1'b0, 2047, 1'b0, 1234, 1'b0, 127);
        6: fuse_word[m] = make_word(1'b1, 1, 1'b1, 2, 1'b1, 127);
        7: begin
          fuse_word[m] = make_word(1'b1, 0, 1'b1, 1, 1'b1, 0);
          fuse_bad[m]  = 1'b1;
        end
        8: fuse_word[m] = make_word(1'b0, 0, 1'b1, depth - 1, 1'b1, 0);
        default: fuse_word[m] = make_word(1'b1, 2047, 1'b1, depth - 1, 1'b0, 3);
      endcase
    end
    latency_max = 3;
    apply_reset();
    check_load("boundaries");

    // every word read with an error
    for (int unsigned m = 0; m < NM; m++) fuse_bad[m] = 1'b1;
    latency_min = 2;
    latency_max = 5;
    apply_reset();
    check_load("all errors");

    // random words, latencies and error rates
    for (int iter = 0; iter < 40; iter++) begin
      int unsigned err_pct;
      err_pct = $urandom_range(0, 30);
      for (int unsigned m = 0; m < NM; m++) fuse_word[m] = random_word(m, err_pct);
      latency_min = $urandom_range(1, 3);
      latency_max = latency_min + $urandom_range(0, MAX_LATENCY - 3);
      apply_reset();
      check_load($sformatf("random %0d", iter));
    end

    // reset in the middle of a load, off the clock edge
    for (int iter = 0; iter < 10; iter++) begin
      for (int unsigned m = 0; m < NM; m++) fuse_word[m] = random_word(m, 10);
      latency_min = 1;
      latency_max = 6;
      apply_reset();
      repeat ($urandom_range(1, NM * 3)) @(posedge clk);
      #3;
      rst_n = 1'b0;
      #1;
      if (remap != '0 || fuse_err_flags != '0 || done || fuse_req) begin
        $error("state kept across an asynchronous reset");
        errors++;
      end
      for (int unsigned m = 0; m < NM; m++) fuse_word[m] = random_word(m, 10);
      apply_reset();
      check_load($sformatf("reset mid-load %0d", iter));
    end

    if (errors == 0) $display("tb_repair: PASS");
    else $fatal(1, "tb_repair: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    repeat (1000000) @(posedge clk);
    $fatal(1, "timeout");
    $finish;
  end

endmodule
