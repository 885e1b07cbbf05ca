module fv_collar_remap #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_PROOF,
    localparam int unsigned DEPTH = CFG.hist_depth,
    localparam int unsigned WIDTH = CFG.hist_width,
    localparam int unsigned AW = cmb_pkg::addr_width(DEPTH)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input cmb_pkg::cmb_remap_t                           remap_i,
    input logic                [                 AW-1:0] watch_row_i,
    input cmb_pkg::cmb_op_t                              op_i,
    input logic                [cmb_pkg::MAX_PWIDTH-1:0] cmp_mask_i,
    input logic                                          clr_i,
    input logic                                          cap_load_i,
    input logic                                          eng_re_i,
    input logic                [                 AW-1:0] eng_raddr_i,
    input logic                                          eng_we_i,
    input logic                [                 AW-1:0] eng_waddr_i,
    input logic                [              WIDTH-1:0] eng_wdata_i,
    input logic                                          scribble_i,
    input logic                                          scribble_entry_i,
    input logic                [                WIDTH:0] scribble_data_i
);

  import cmb_pkg::*;

  typedef struct packed {
    logic          re;
    logic [AW-1:0] addr;
  } rd_req_t;

  typedef struct packed {
    logic             we;
    logic [AW-1:0]    addr;
    logic [WIDTH-1:0] data;
  } eng_wr_req_t;

  typedef struct packed {
    logic           we;
    logic [AW-1:0]  addr;
    logic [WIDTH:0] data;
  } mem_wr_req_t;

  function automatic logic remapped(logic [AW-1:0] row);
    return (remap_i.row0_valid && remap_i.row0 == FUSE_ROW_W'(row))
        || (remap_i.row1_valid && remap_i.row1 == FUSE_ROW_W'(row));
  endfunction

  // collar under proof
  rd_req_t                 eng_rd;
  eng_wr_req_t             eng_wr;
  rd_req_t                 mem_rd;
  mem_wr_req_t             mem_wr;
  logic        [WIDTH-1:0] eng_rdata;
  logic        [  WIDTH:0] mem_rdata;

  assign eng_rd = '{re: eng_re_i, addr: eng_raddr_i};
  assign eng_wr = '{we: eng_we_i, addr: eng_waddr_i, data: eng_wdata_i};

  // the proof reads no test results
  /* verilator lint_off PINCONNECTEMPTY */
  cmb_collar_2p #(
      .CFG         (CFG),
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .eng_rd_req_t(rd_req_t),
      .eng_wr_req_t(eng_wr_req_t),
      .mem_rd_req_t(rd_req_t),
      .mem_wr_req_t(mem_wr_req_t)
  ) u_collar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mode_i     (MODE_FUNC),
      .remap_i    (remap_i),
      .op_i       (op_i),
      .cmp_mask_i (cmp_mask_i),
      .clr_i      (clr_i),
      .cap_load_i (cap_load_i),
      .eng_rd_i   (eng_rd),
      .eng_rdata_o(eng_rdata),
      .eng_wr_i   (eng_wr),
      .mem_rd_o   (mem_rd),
      .mem_rdata_i(mem_rdata),
      .mem_wr_o   (mem_wr),
      .rec_o      (),
      .cap_o      (),
      .fail_flag_o(),
      .fail_cnt_o (),
      .proto_err_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // macro model
  // a row named by a remap entry may be overwritten at any time with any value, because the
  // spare row must be the only location that serves it.
  logic [WIDTH:0] rows           [DEPTH];
  logic [ AW-1:0] scribble_row;
  logic           scribble_valid;

  assign scribble_row = scribble_entry_i ? AW'(remap_i.row1) : AW'(remap_i.row0);
  assign scribble_valid = scribble_i && (scribble_entry_i ? remap_i.row1_valid : remap_i.row0_valid);

  always_ff @(posedge clk_i) begin
    if (mem_rd.re) begin
      mem_rdata <= rows[mem_rd.addr];
    end
    if (mem_wr.we) begin
      rows[mem_wr.addr] <= mem_wr.data;
    end
    if (scribble_valid) begin
      rows[scribble_row] <= scribble_data_i;
    end
  end

  // last write to the watched row
  logic             shadow_valid;
  logic [WIDTH-1:0] shadow_data;
  logic             watch_read;
  logic             watch_write;

  assign watch_read  = eng_re_i && eng_raddr_i == watch_row_i;
  assign watch_write = eng_we_i && eng_waddr_i == watch_row_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid <= 1'b0;
    end else if (watch_write) begin
      shadow_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_write) begin
      shadow_data <= eng_wdata_i;
    end
  end

`ifdef FORMAL
  // expected read data
  logic             expect_valid;
  logic [WIDTH-1:0] expect_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid <= 1'b0;
    end else begin
      expect_valid <= watch_read && shadow_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_read) begin
      expect_data <= shadow_data;
    end
  end

  // environment
  logic                started = 1'b0;
  cmb_remap_t          remap_first;
  logic       [AW-1:0] watch_first;

  always_ff @(posedge clk_i) begin
    started     <= 1'b1;
    remap_first <= remap_i;
    watch_first <= watch_row_i;
  end

  always_comb begin
    assume (rst_ni == started);
    assume (!remap_i.row0_valid || 32'(remap_i.row0) < DEPTH);
    assume (!remap_i.row1_valid || 32'(remap_i.row1) < DEPTH);
    assume (!(remap_i.row0_valid && remap_i.row1_valid && remap_i.row0 == remap_i.row1));
    assume (!remap_i.col_valid || 32'(remap_i.col) <= WIDTH);
    assume (rst_ni || !(eng_re_i || eng_we_i));
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      assume (remap_i == remap_first);
      assume (watch_row_i == watch_first);
    end
  end

  // proved properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_write_reaches_macro_row : assert (!eng_we_i || (mem_wr.we && mem_wr.addr == eng_waddr_i));
      p_macro_written_by_engine_only : assert (eng_we_i || !mem_wr.we);
      p_unmapped_row_reads_macro_row :
      assert (!(eng_re_i && !remapped(eng_raddr_i)) || (mem_rd.re && mem_rd.addr == eng_raddr_i));
      p_read_returns_last_write : assert (!expect_valid || eng_rdata == expect_data);
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (expect_valid && remap_i.row0_valid && remap_i.row0 == FUSE_ROW_W'(watch_row_i));
      cover (expect_valid && remap_i.row1_valid && remap_i.row1 == FUSE_ROW_W'(watch_row_i));
      cover (expect_valid && !remapped(watch_row_i) && remap_i.row0_valid && remap_i.row1_valid);
      cover (expect_valid && remap_i.col_valid && remapped(watch_row_i));
    end
  end
`else
  // the same properties for simulation
  /* verilator lint_off SYNCASYNCNET */
  a_write_reaches_macro_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_we_i |-> mem_wr.we && mem_wr.addr == eng_waddr_i);

  a_macro_written_by_engine_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_wr.we |-> eng_we_i);

  a_unmapped_row_reads_macro_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_re_i && !remapped(
      eng_raddr_i
  ) |-> mem_rd.re && mem_rd.addr == eng_raddr_i);

  a_read_returns_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_read && shadow_valid |=> eng_rdata == $past(
      shadow_data
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
