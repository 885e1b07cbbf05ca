module tb_tt_formal;

  import cmb_pkg::*;

  localparam cmb_cfg_t CFG = CMB_CFG_PROOF;
  localparam int unsigned DEPTH = CFG.hist_depth;
  localparam int unsigned WIDTH = CFG.hist_width;
  localparam int unsigned AW = addr_width(DEPTH);
  localparam int unsigned K = 3;
  localparam int unsigned LANES = 3;
  localparam int unsigned EPISODES = 100;
  localparam int unsigned CYCLES = 400;

  logic clk;
  logic [LANES-1:0] lane_done;
  int unsigned words[LANES];
  int unsigned hold_reads[LANES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // one harness a bound mode: 0 free traffic, 1 fair traffic, 2 fair traffic that spares the word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                   rst_n;
    logic                   transp;
    cmb_remap_t             remap;
    logic       [   AW-1:0] watch_row;
    logic                   eng_re;
    logic       [   AW-1:0] eng_raddr;
    logic                   eng_we;
    logic       [   AW-1:0] eng_waddr;
    logic       [WIDTH-1:0] eng_wdata;
    logic                   tt_start;
    logic       [   AW-1:0] tt_addr;
    logic       [   AW-1:0] tt_last;
    logic                   tt_stop;
    logic       [  WIDTH:0] other_rdata;

    fv_tt #(
        .CFG       (CFG),
        .BOUND_MODE(lane),
        .K         (K)
    ) u_fv (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .transp_i     (transp),
        .remap_i      (remap),
        .watch_row_i  (watch_row),
        .eng_re_i     (eng_re),
        .eng_raddr_i  (eng_raddr),
        .eng_we_i     (eng_we),
        .eng_waddr_i  (eng_waddr),
        .eng_wdata_i  (eng_wdata),
        .tt_start_i   (tt_start),
        .tt_addr_i    (tt_addr),
        .tt_last_i    (tt_last),
        .tt_stop_i    (tt_stop),
        .other_rdata_i(other_rdata)
    );

    function automatic logic [AW-1:0] pick_row(logic [AW-1:0] word);
      case ($urandom_range(
          3
      ))
        0: return watch_row;
        1: return word;
        2: return AW'(remap.row0);
        default: return AW'($urandom_range(DEPTH - 1));
      endcase
    endfunction

    function automatic cmb_remap_t legal_remap();
      cmb_remap_t result;
      result            = '0;
      result.row0_valid = 1'($urandom);
      result.row0       = FUSE_ROW_W'($urandom_range(DEPTH - 1));
      result.row1_valid = 1'($urandom);
      result.row1       = FUSE_ROW_W'($urandom_range(DEPTH - 1));
      if (result.row1 == result.row0) begin
        result.row1 = FUSE_ROW_W'((32'(result.row0) + 1) % DEPTH);
      end
      result.col_valid = 1'($urandom);
      result.col       = COL_W'($urandom_range(WIDTH));
      return result;
    endfunction

    task automatic idle_inputs();
      eng_re    = 1'b0;
      eng_raddr = '0;
      eng_we    = 1'b0;
      eng_waddr = '0;
      eng_wdata = '0;
      tt_start  = 1'b0;
      tt_addr   = '0;
      tt_last   = '0;
      tt_stop   = 1'b0;
      other_rdata = '0;
    endtask

    initial begin
      int rd_busy;
      int wr_busy;
      lane_done[lane] = 1'b0;
      words[lane] = 0;
      hold_reads[lane] = 0;
      rst_n = 1'b0;
      transp = 1'b0;
      remap = '0;
      watch_row = '0;
      idle_inputs();

      for (int unsigned episode = 0; episode < EPISODES; episode++) begin
        // remap and watched row change only in reset
        @(negedge clk);
        rst_n  = 1'b0;
        transp = 1'b0;
        idle_inputs();
        remap = legal_remap();
        watch_row = AW'($urandom_range(DEPTH - 1));
        @(negedge clk);
        rst_n   = 1'b1;
        rd_busy = 0;
        wr_busy = 0;

        for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
          @(negedge clk);
          if (u_fv.tt_done) words[lane]++;
          if (u_fv.u_collar.u_core.hold_hit) hold_reads[lane]++;

          // mode changes only while the word engine is idle
          if (u_fv.tt_idle && $urandom_range(99) < 5) transp = !transp;
          tt_start = transp && u_fv.tt_idle && $urandom_range(99) < 30;
          tt_addr  = AW'($urandom_range(DEPTH - 1));
          tt_last  = AW'($urandom_range(DEPTH - 1));
          tt_stop  = $urandom_range(99) < 3;

          eng_re    = $urandom_range(99) < 60;
          eng_raddr = pick_row(u_fv.tt_word);
          eng_we    = $urandom_range(99) < 50;
          eng_waddr = pick_row(u_fv.tt_word);
          eng_wdata = WIDTH'($urandom);
          other_rdata = (WIDTH + 1)'($urandom);
          if (lane != 0) begin
            if (rd_busy == int'(K) - 1) eng_re = 1'b0;
            if (wr_busy == int'(K) - 1) eng_we = 1'b0;
          end
          if (lane == 2 && u_fv.tt_state != 0 && eng_waddr == u_fv.tt_word) eng_we = 1'b0;
          rd_busy = eng_re ? rd_busy + 1 : 0;
          wr_busy = eng_we ? wr_busy + 1 : 0;
        end
      end

      @(negedge clk);
      idle_inputs();
      lane_done[lane] = 1'b1;
    end
  end

  int unsigned empty_lanes = 0;

  initial begin
    wait (&lane_done);
    repeat (2) @(negedge clk);
    for (int lane = 0; lane < int'(LANES); lane++) begin
      $display(
          "tb_tt_formal: bound mode %0d, %0d words reported, %0d reads from the holding register",
          lane, words[lane], hold_reads[lane]);
      if (words[lane] == 0 || hold_reads[lane] == 0) begin
        $error("tb_tt_formal: lane %0d saw no word or no hold window read", lane);
        empty_lanes++;
      end
    end
    if (empty_lanes == 0) $display("tb_tt_formal: PASS");
    $finish;
  end

endmodule
