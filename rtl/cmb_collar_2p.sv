module cmb_collar_2p #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 72,
    parameter type eng_rd_req_t = logic,
    parameter type eng_wr_req_t = logic,
    parameter type mem_rd_req_t = logic,
    parameter type mem_wr_req_t = logic,
    localparam int unsigned AW = cmb_pkg::addr_width(DEPTH)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  cmb_pkg::cmb_mode_e                               mode_i,
    input  cmb_pkg::cmb_remap_t                              remap_i,
    input  cmb_pkg::cmb_op_t                                 op_i,
    input  logic                   [cmb_pkg::MAX_PWIDTH-1:0] cmp_mask_i,
    input  logic                                             clr_i,
    input  logic                                             cap_load_i,
    input  eng_rd_req_t                                      eng_rd_i,
    output logic                   [              WIDTH-1:0] eng_rdata_o,
    input  eng_wr_req_t                                      eng_wr_i,
    output mem_rd_req_t                                      mem_rd_o,
    input  logic                   [                WIDTH:0] mem_rdata_i,
    output mem_wr_req_t                                      mem_wr_o,
    output cmb_pkg::cmb_fail_rec_t                           rec_o,
    output cmb_pkg::cmb_cap_data_t                           cap_o,
    output logic                                             fail_flag_o,
    output logic                   [cmb_pkg::FAIL_CNT_W-1:0] fail_cnt_o,
    output logic                                             proto_err_o,
    input  logic                                             tt_start_i,
    input  logic                   [                 AW-1:0] tt_addr_i,
    input  logic                   [                 AW-1:0] tt_last_i,
    input  logic                                             tt_stop_i,
    output logic                                             tt_in_word_o,
    output logic                                             tt_idle_o,
    output logic                                             tt_done_o,
    output logic                                             tt_skip_o,
    output logic                                             tt_fail_o,
    output cmb_pkg::cmb_fail_rec_t                           tt_rec_o
);

  logic                    mem_re;
  logic [ AW-1:0]          mem_raddr;
  logic                    mem_we;
  logic [ AW-1:0]          mem_waddr;
  logic [WIDTH:0]          mem_wdata;
  logic                    spare_we;
  logic                    spare_sel;
  logic [    1:0][WIDTH:0] spare_rows;

  cmb_collar_core #(
      .CFG        (CFG),
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .TRANSPARENT(1'b1)
  ) u_core (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mode_i      (mode_i),
      .remap_i     (remap_i),
      .op_i        (op_i),
      .cmp_mask_i  (cmp_mask_i),
      .clr_i       (clr_i),
      .cap_load_i  (cap_load_i),
      .eng_re_i    (eng_rd_i.re),
      .eng_raddr_i (eng_rd_i.addr),
      .eng_we_i    (eng_wr_i.we),
      .eng_waddr_i (eng_wr_i.addr),
      .eng_wdata_i (eng_wr_i.data),
      .eng_rdata_o (eng_rdata_o),
      .mem_re_o    (mem_re),
      .mem_raddr_o (mem_raddr),
      .mem_we_o    (mem_we),
      .mem_waddr_o (mem_waddr),
      .mem_wdata_o (mem_wdata),
      .mem_rdata_i (mem_rdata_i),
      .spare_we_o  (spare_we),
      .spare_sel_o (spare_sel),
      .spare_rows_i(spare_rows),
      .rec_o       (rec_o),
      .cap_o       (cap_o),
      .fail_flag_o (fail_flag_o),
      .fail_cnt_o  (fail_cnt_o),
      .proto_err_o (proto_err_o),
      .tt_start_i  (tt_start_i),
      .tt_addr_i   (tt_addr_i),
      .tt_last_i   (tt_last_i),
      .tt_stop_i   (tt_stop_i),
      .tt_in_word_o(tt_in_word_o),
      .tt_idle_o   (tt_idle_o),
      .tt_done_o   (tt_done_o),
      .tt_skip_o   (tt_skip_o),
      .tt_fail_o   (tt_fail_o),
      .tt_rec_o    (tt_rec_o)
  );

  cmb_spare_rows #(
      .WIDTH(WIDTH)
  ) u_spare (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (spare_we),
      .sel_i  (spare_sel),
      .wdata_i(mem_wdata),
      .rows_o (spare_rows)
  );

  always_comb begin
    mem_rd_o      = '0;
    mem_rd_o.re   = mem_re;
    mem_rd_o.addr = mem_raddr;
    mem_wr_o      = '0;
    mem_wr_o.we   = mem_we;
    mem_wr_o.addr = mem_waddr;
    mem_wr_o.data = mem_wdata;
  end

`ifndef SYNTHESIS
  initial begin
    assert ($bits(eng_wr_i.data) == int'(WIDTH));
    assert ($bits(mem_wr_o.data) == int'(WIDTH + 1));
    assert ($bits(mem_rd_o.addr) == int'(AW));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(mode_i inside {cmb_pkg::MODE_FUNC, cmb_pkg::MODE_TRANSP}) && !$past(
      op_i.valid
  ) |-> !mem_rd_o.re && !mem_wr_o.we);
`endif

endmodule
