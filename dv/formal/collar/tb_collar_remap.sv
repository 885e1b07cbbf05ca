module tb_collar_remap;

  import cmb_pkg::*;

  localparam cmb_cfg_t CFG = CMB_CFG_PROOF;
  localparam int unsigned DEPTH = CFG.hist_depth;
  localparam int unsigned WIDTH = CFG.hist_width;
  localparam int unsigned AW = addr_width(DEPTH);
  localparam int unsigned EPISODES = 200;
  localparam int unsigned CYCLES = 300;

  logic                        clk;
  logic                        rst_n;
  cmb_remap_t                  remap;
  logic       [        AW-1:0] watch_row;
  cmb_op_t                     op;
  logic       [MAX_PWIDTH-1:0] cmp_mask;
  logic                        clr;
  logic                        cap_load;
  logic                        eng_re;
  logic       [        AW-1:0] eng_raddr;
  logic                        eng_we;
  logic       [        AW-1:0] eng_waddr;
  logic       [     WIDTH-1:0] eng_wdata;
  logic                        scribble;
  logic                        scribble_entry;
  logic       [       WIDTH:0] scribble_data;

  fv_collar_remap #(
      .CFG(CFG)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .remap_i         (remap),
      .watch_row_i     (watch_row),
      .op_i            (op),
      .cmp_mask_i      (cmp_mask),
      .clr_i           (clr),
      .cap_load_i      (cap_load),
      .eng_re_i        (eng_re),
      .eng_raddr_i     (eng_raddr),
      .eng_we_i        (eng_we),
      .eng_waddr_i     (eng_waddr),
      .eng_wdata_i     (eng_wdata),
      .scribble_i      (scribble),
      .scribble_entry_i(scribble_entry),
      .scribble_data_i (scribble_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // rows of interest are drawn more often than the rest
  function automatic logic [AW-1:0] pick_row();
    int unsigned kind;
    kind = $urandom_range(3);
    case (kind)
      0: return watch_row;
      1: return AW'(remap.row0);
      2: return AW'(remap.row1);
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
    op        = '0;
    cmp_mask  = '0;
    clr       = 1'b0;
    // the collar takes a capture load only after a failing read, so it stays low
    cap_load  = 1'b0;
    eng_re    = 1'b0;
    eng_raddr = '0;
    eng_we    = 1'b0;
    eng_waddr = '0;
    eng_wdata = '0;
    scribble  = 1'b0;
  endtask

  int unsigned checks;
  int unsigned remapped_checks;
  logic        watch_written;

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    checks          = 0;
    remapped_checks = 0;
    rst_n           = 1'b0;
    remap           = '0;
    watch_row       = '0;
    scribble_entry  = 1'b0;
    scribble_data   = '0;
    idle_inputs();

    for (int unsigned episode = 0; episode < EPISODES; episode++) begin
      // remap and watched row change only in reset
      @(negedge clk);
      rst_n = 1'b0;
      idle_inputs();
      remap     = legal_remap();
      watch_row = AW'($urandom_range(DEPTH - 1));
      @(negedge clk);
      rst_n         = 1'b1;
      watch_written = 1'b0;

      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        if (eng_re && eng_raddr == watch_row && watch_written) begin
          checks++;
          if ((remap.row0_valid && remap.row0 == FUSE_ROW_W'(watch_row))
              || (remap.row1_valid && remap.row1 == FUSE_ROW_W'(watch_row))) begin
            remapped_checks++;
          end
        end
        if (eng_we && eng_waddr == watch_row) watch_written = 1'b1;
        op             = $bits(cmb_op_t)'($urandom);
        cmp_mask       = MAX_PWIDTH'({$urandom, $urandom, $urandom});
        clr            = 1'($urandom);
        eng_re         = $urandom_range(99) < 60;
        eng_raddr      = pick_row();
        eng_we         = $urandom_range(99) < 50;
        eng_waddr      = pick_row();
        eng_wdata      = WIDTH'($urandom);
        scribble       = 1'($urandom);
        scribble_entry = 1'($urandom);
        scribble_data  = (WIDTH + 1)'($urandom);
      end
    end

    @(negedge clk);
    idle_inputs();
    repeat (2) @(negedge clk);
    $display("tb_collar_remap: %0d episodes, %0d checked reads, %0d of them remapped", EPISODES,
             checks, remapped_checks);
    if (checks == 0 || remapped_checks == 0) begin
      $error("tb_collar_remap: no read of a written row was checked");
      $display("TEST tb_collar_remap FAIL: no checked read");
    end else begin
      $display("TEST tb_collar_remap PASS");
    end
    $finish;
  end

  initial begin
    repeat (EPISODES * (CYCLES + 4) + 100) @(posedge clk);
    $error("tb_collar_remap: cycle limit reached");
    $display("TEST tb_collar_remap FAIL: cycle limit");
    $finish;
  end

endmodule
