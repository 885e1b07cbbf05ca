module cmb_collar_core #(
    // CFG keeps the parameter list of the collars, nothing here reads it
    /* verilator lint_off UNUSEDPARAM */
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 72,
    parameter bit TRANSPARENT = 1'b0,
    localparam int unsigned AW = cmb_pkg::addr_width(DEPTH)
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  cmb_pkg::cmb_mode_e                                        mode_i,
    input  cmb_pkg::cmb_remap_t                                       remap_i,
    input  cmb_pkg::cmb_op_t                                          op_i,
    input  logic                   [cmb_pkg::MAX_PWIDTH-1:0]          cmp_mask_i,
    input  logic                                                      clr_i,
    input  logic                                                      cap_load_i,
    input  logic                                                      eng_re_i,
    input  logic                   [                 AW-1:0]          eng_raddr_i,
    input  logic                                                      eng_we_i,
    input  logic                   [                 AW-1:0]          eng_waddr_i,
    input  logic                   [              WIDTH-1:0]          eng_wdata_i,
    output logic                   [              WIDTH-1:0]          eng_rdata_o,
    output logic                                                      mem_re_o,
    output logic                   [                 AW-1:0]          mem_raddr_o,
    output logic                                                      mem_we_o,
    output logic                   [                 AW-1:0]          mem_waddr_o,
    output logic                   [                WIDTH:0]          mem_wdata_o,
    input  logic                   [                WIDTH:0]          mem_rdata_i,
    output logic                                                      spare_we_o,
    output logic                                                      spare_sel_o,
    input  logic                   [                    1:0][WIDTH:0] spare_rows_i,
    output cmb_pkg::cmb_fail_rec_t                                    rec_o,
    output cmb_pkg::cmb_cap_data_t                                    cap_o,
    output logic                                                      fail_flag_o,
    output logic                   [cmb_pkg::FAIL_CNT_W-1:0]          fail_cnt_o,
    output logic                                                      proto_err_o,
    input  logic                                                      tt_start_i,
    input  logic                   [                 AW-1:0]          tt_addr_i,
    input  logic                   [                 AW-1:0]          tt_last_i,
    input  logic                                                      tt_stop_i,
    output logic                                                      tt_in_word_o,
    output logic                                                      tt_idle_o,
    output logic                                                      tt_done_o,
    output logic                                                      tt_skip_o,
    output logic                                                      tt_fail_o,
    output cmb_pkg::cmb_fail_rec_t                                    tt_rec_o
);

  import cmb_pkg::*;

  localparam int unsigned PWIDTH = WIDTH + 1;

  typedef struct packed {
    logic              write;
    logic              pol;
    cmb_bg_e           bg;
    logic              phys;
    logic              spare;
    logic              spare_idx;
    logic [ROW_W-1:0]  addr;
    logic [ELEM_W-1:0] elem;
    logic [OPI_W-1:0]  opi;
  } op_reg_t;

  function automatic logic remap_hit(logic valid, logic [FUSE_ROW_W-1:0] entry, logic [AW-1:0] row);
    return valid && (entry == FUSE_ROW_W'(row));
  endfunction

  // op register
  logic    op_in_range;
  logic    op_valid_q;
  op_reg_t op_q;

  assign op_in_range = op_i.phys ? (int'(op_i.addr) < int'(DEPTH + 2)) : (int'(op_i.addr) < int'(DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= op_i.valid && op_in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    op_q.write     <= op_i.write;
    op_q.pol       <= op_i.pol;
    op_q.bg        <= op_i.bg;
    op_q.phys      <= op_i.phys;
    op_q.spare     <= op_i.phys && (int'(op_i.addr) >= int'(DEPTH));
    op_q.spare_idx <= (int'(op_i.addr) == int'(DEPTH + 1));
    op_q.addr      <= op_i.addr;
    op_q.elem      <= op_i.elem;
    op_q.opi       <= op_i.opi;
  end

  // port owner
  logic eng_owns;

  always_comb begin
    eng_owns = 1'b0;
    case (mode_i)
      MODE_FUNC:   eng_owns = 1'b1;
      MODE_TRANSP: eng_owns = 1'b1;
      MODE_MARCH:  eng_owns = 1'b0;
      MODE_FENCED: eng_owns = 1'b0;
    endcase
  end

  logic test_rd;
  logic test_wr;
  logic test_phys;
  logic transp;

  assign test_rd   = !eng_owns && op_valid_q && !op_q.write;
  assign test_wr   = !eng_owns && op_valid_q && op_q.write;
  assign test_phys = !eng_owns && op_q.phys;
  assign transp    = TRANSPARENT && (mode_i == MODE_TRANSP);

  // test pattern
  logic [WIDTH:0] pattern;

  always_comb begin
    for (int unsigned j = 0; j < PWIDTH; j++) begin
      pattern[j] = op_q.pol ^ bg_bit(op_q.bg, op_q.addr[0], j);
    end
  end

  // transparent word engine
  logic             tt_rd_offer;
  logic             tt_wr_offer;
  logic [   AW-1:0] tt_addr;
  logic [WIDTH-1:0] tt_wdata;
  logic             hold_hit;
  logic [WIDTH-1:0] hold_data;
  logic [WIDTH-1:0] rd_logical;

  if (TRANSPARENT) begin : g_tt
    cmb_tt_word #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tt (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .active_i   (transp),
        .start_i    (tt_start_i && transp),
        .addr_i     (tt_addr_i),
        .last_i     (tt_last_i),
        .stop_i     (tt_stop_i),
        .eng_re_i   (eng_re_i),
        .eng_raddr_i(eng_raddr_i),
        .eng_we_i   (eng_we_i),
        .eng_waddr_i(eng_waddr_i),
        .rd_offer_o (tt_rd_offer),
        .wr_offer_o (tt_wr_offer),
        .addr_o     (tt_addr),
        .wdata_o    (tt_wdata),
        .rdata_i    (rd_logical),
        .col_valid_i(remap_i.col_valid),
        .col_i      (remap_i.col),
        .hold_hit_o (hold_hit),
        .hold_o     (hold_data),
        .in_word_o  (tt_in_word_o),
        .idle_o     (tt_idle_o),
        .done_o     (tt_done_o),
        .skip_o     (tt_skip_o),
        .fail_o     (tt_fail_o),
        .rec_o      (tt_rec_o)
    );
  end else begin : g_no_tt
    logic unused_tt;
    assign unused_tt    = ^{tt_start_i, tt_addr_i, tt_last_i, tt_stop_i};
    assign tt_rd_offer  = 1'b0;
    assign tt_wr_offer  = 1'b0;
    assign tt_addr      = '0;
    assign tt_wdata     = '0;
    assign hold_hit     = 1'b0;
    assign hold_data    = '0;
    assign tt_in_word_o = 1'b0;
    assign tt_idle_o    = 1'b1;
    assign tt_done_o    = 1'b0;
    assign tt_skip_o    = 1'b0;
    assign tt_fail_o    = 1'b0;
    assign tt_rec_o     = '0;
  end

  // port mux
  // the engine's enables steer the row select directly, so the engine row
  // passes one 2:1 level; the test side is settled from registers and the mode
  logic             rd_eng_sel;
  logic             wr_eng_sel;
  logic [   AW-1:0] test_row;
  logic [WIDTH-1:0] test_wr_logical;
  logic [   AW-1:0] rd_row;
  logic [   AW-1:0] wr_row;

  assign rd_eng_sel      = eng_owns && (eng_re_i || !transp);
  assign wr_eng_sel      = eng_owns && (eng_we_i || !transp);
  assign test_row        = transp ? tt_addr : op_q.addr[AW-1:0];
  assign test_wr_logical = transp ? tt_wdata : pattern[WIDTH-1:0];

  assign rd_row          = rd_eng_sel ? eng_raddr_i : test_row;
  assign wr_row          = wr_eng_sel ? eng_waddr_i : test_row;

  always_comb begin
    if (eng_owns) begin
      mem_re_o = eng_re_i || tt_rd_offer;
      mem_we_o = eng_we_i || tt_wr_offer;
    end else begin
      mem_re_o = test_rd && !op_q.spare;
      mem_we_o = test_wr && !op_q.spare;
    end
  end

  assign mem_raddr_o = rd_row;
  assign mem_waddr_o = wr_row;

  // column shift
  logic [WIDTH-1:0] shift;
  logic [WIDTH-1:0] rd_shift_q;
  logic [  WIDTH:0] rd_physical;

  cmb_steer #(
      .WIDTH(WIDTH)
  ) u_steer (
      .col_valid_i(remap_i.col_valid),
      .col_i      (remap_i.col),
      .shift_o    (shift),
      .weng_sel_i (wr_eng_sel),
      .weng_i     (eng_wdata_i),
      .wtest_raw_i(test_phys),
      .wtest_i    (test_wr_logical),
      .wtest_raw_data_i(pattern),
      .wdata_o    (mem_wdata_o),
      .rshift_i   (rd_shift_q),
      .rdata_i    (rd_physical),
      .rdata_o    (rd_logical)
  );


  // spare row write
  // rows are compared on both sides of the port mux and each spare row gets
  // its own enable, so the engine's write enable does not steer an address
  // ahead of the comparators
  logic test_hit0;
  logic test_hit1;
  logic eng_wr_hit0;
  logic eng_wr_hit1;
  logic tt_wr_take;
  logic spare_wr0;
  logic spare_wr1;

  assign test_hit0   = remap_hit(remap_i.row0_valid, remap_i.row0, test_row);
  assign test_hit1   = remap_hit(remap_i.row1_valid, remap_i.row1, test_row);
  assign eng_wr_hit0 = remap_hit(remap_i.row0_valid, remap_i.row0, eng_waddr_i);
  assign eng_wr_hit1 = remap_hit(remap_i.row1_valid, remap_i.row1, eng_waddr_i);
  assign tt_wr_take  = tt_wr_offer && !eng_we_i;

  always_comb begin
    if (eng_owns) begin
      spare_wr0 = (eng_we_i && eng_wr_hit0) || (tt_wr_take && test_hit0);
      spare_wr1 = (eng_we_i && eng_wr_hit1) || (tt_wr_take && test_hit1);
    end else if (op_q.phys) begin
      spare_wr0 = test_wr && op_q.spare && !op_q.spare_idx;
      spare_wr1 = test_wr && op_q.spare && op_q.spare_idx;
    end else begin
      spare_wr0 = test_wr && test_hit0;
      spare_wr1 = test_wr && test_hit1;
    end
  end

  assign spare_we_o  = spare_wr0 || spare_wr1;
  assign spare_sel_o = spare_wr1;

  // read issue
  logic rd_hit0;
  logic rd_hit1;
  logic rd_use_spare;
  logic rd_spare_idx;

  assign rd_hit0 = rd_eng_sel ? remap_hit(
      remap_i.row0_valid, remap_i.row0, eng_raddr_i
  ) : test_hit0;
  assign rd_hit1 = rd_eng_sel ? remap_hit(
      remap_i.row1_valid, remap_i.row1, eng_raddr_i
  ) : test_hit1;
  assign rd_use_spare = test_phys ? op_q.spare : (rd_hit0 || rd_hit1);
  assign rd_spare_idx = test_phys ? op_q.spare_idx : !rd_hit0;

  logic                 use_spare_q;
  logic                 spare_idx_q;
  logic                 eng_zero_q;
  logic                 test_rd_q;
  logic                 test_phys_q;
  cmb_bg_e              test_bg_q;
  logic                 test_pol_q;
  logic    [ ROW_W-1:0] test_row_q;
  logic    [ELEM_W-1:0] test_elem_q;
  logic    [ OPI_W-1:0] test_opi_q;
  logic                 test_col_valid_q;
  logic    [ COL_W-1:0] test_col_q;

  // reads in reset and outside functional mode return zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_spare_q <= 1'b0;
      rd_shift_q  <= '0;
      eng_zero_q  <= 1'b1;
      test_rd_q   <= 1'b0;
    end else begin
      use_spare_q <= rd_use_spare;
      rd_shift_q  <= shift;
      eng_zero_q  <= !eng_owns;
      test_rd_q   <= test_rd;
    end
  end

  always_ff @(posedge clk_i) begin
    spare_idx_q      <= rd_spare_idx;
    test_phys_q      <= op_q.phys;
    test_bg_q        <= op_q.bg;
    test_pol_q       <= op_q.pol;
    test_row_q       <= op_q.addr;
    test_elem_q      <= op_q.elem;
    test_opi_q       <= op_q.opi;
    test_col_valid_q <= remap_i.col_valid;
    test_col_q       <= remap_i.col;
  end

  // read return
  // the spare row is selected in the return cycle, when every write issued
  // before the read has landed and one issued with it has not, and a cell
  // forced in the row reads as forced
  assign rd_physical = use_spare_q ? spare_rows_i[spare_idx_q] : mem_rdata_i;
  assign eng_rdata_o = hold_hit ? hold_data : (eng_zero_q ? '0 : rd_logical);

  // dropped engine accesses
  logic proto_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= !eng_owns && (eng_re_i || eng_we_i);
    end
  end

  assign proto_err_o = proto_err_q;

  // compare and record
  cmb_check #(
      .WIDTH(WIDTH)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_valid_i (test_rd_q),
      .phys_i     (test_phys_q),
      .bg_i       (test_bg_q),
      .pol_i      (test_pol_q),
      .row_i      (test_row_q),
      .elem_i     (test_elem_q),
      .opi_i      (test_opi_q),
      .col_valid_i(test_col_valid_q),
      .col_i      (test_col_q),
      .word_i     (test_phys_q ? rd_physical : {1'b0, rd_logical}),
      .cmp_mask_i (cmp_mask_i),
      .clr_i      (clr_i),
      .cap_load_i (cap_load_i),
      .rec_o      (rec_o),
      .cap_o      (cap_o),
      .fail_flag_o(fail_flag_o),
      .fail_cnt_o (fail_cnt_o)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !eng_owns |-> (mem_re_o == (test_rd && !op_q.spare)) && (mem_we_o == (test_wr && !op_q.spare)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mem_re_o && mem_we_o && !eng_owns));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    remap_i.row0_valid && remap_i.row1_valid |-> remap_i.row0 != remap_i.row1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({rd_hit0, rd_hit1}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({spare_wr0, spare_wr1}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({eng_wr_hit0, eng_wr_hit1}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({test_hit0, test_hit1}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.valid |-> $past(
      op_i.valid && !op_i.write && op_in_range, REC_LAT
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_rd |-> ##(REC_LAT-1) rec_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_owns && eng_re_i |-> mem_re_o && mem_raddr_o == eng_raddr_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_owns && eng_we_i |-> mem_we_o && mem_waddr_o == eng_waddr_i && wr_eng_sel);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !transp |-> !tt_rd_offer && !tt_wr_offer);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !remap_i.col_valid || int'(remap_i.col) <= int'(WIDTH));
`endif

endmodule
