module fv_tt #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_PROOF,
    // 0: safety only, 1: word bound with engine writes to the word, 2: word bound without them
    parameter int unsigned BOUND_MODE = 0,
    // the engine leaves each port idle at least once in every K cycles
    parameter int unsigned K = 3,
    localparam int unsigned DEPTH = CFG.hist_depth,
    localparam int unsigned WIDTH = CFG.hist_width,
    localparam int unsigned AW = cmb_pkg::addr_width(DEPTH)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            transp_i,
    input cmb_pkg::cmb_remap_t             remap_i,
    input logic                [   AW-1:0] watch_row_i,
    input logic                            eng_re_i,
    input logic                [   AW-1:0] eng_raddr_i,
    input logic                            eng_we_i,
    input logic                [   AW-1:0] eng_waddr_i,
    input logic                [WIDTH-1:0] eng_wdata_i,
    input logic                            tt_start_i,
    input logic                [   AW-1:0] tt_addr_i,
    input logic                [   AW-1:0] tt_last_i,
    input logic                            tt_stop_i,
    input logic                [  WIDTH:0] other_rdata_i
);

  import cmb_pkg::*;

  // cycles from a start or a word report to the next word report
  localparam int unsigned BOUND_CLEAN = 4 * K + 3;
  localparam int unsigned BOUND_ABORTS = 16 * K + 6;
  localparam int unsigned BOUND = (BOUND_MODE == 2) ? BOUND_CLEAN : BOUND_ABORTS;

  // word engine states as numbered in the RTL
  localparam int S_IDLE = 0;
  localparam int S_W1 = 3;
  localparam int S_R2 = 4;
  localparam int S_W2 = 5;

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

  function automatic logic [WIDTH-1:0] to_logical(logic [WIDTH:0] phys);
    logic [WIDTH-1:0] word;
    for (int j = 0; j < int'(WIDTH); j++) begin
      word[j] = (remap_i.col_valid && int'(remap_i.col) <= j) ? phys[j+1] : phys[j];
    end
    return word;
  endfunction

  // collar under proof
  rd_req_t                 eng_rd;
  eng_wr_req_t             eng_wr;
  rd_req_t                 mem_rd;
  mem_wr_req_t             mem_wr;
  logic        [WIDTH-1:0] eng_rdata;
  logic        [  WIDTH:0] mem_rdata;
  logic                    tt_idle;
  logic                    tt_done;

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
      .mode_i     (transp_i ? MODE_TRANSP : MODE_FUNC),
      .remap_i    (remap_i),
      .op_i       ('0),
      .cmp_mask_i ('0),
      .clr_i      (1'b0),
      .cap_load_i (1'b0),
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
      .proto_err_o(),
      .tt_start_i (tt_start_i),
      .tt_addr_i  (tt_addr_i),
      .tt_last_i  (tt_last_i),
      .tt_stop_i  (tt_stop_i),
      .tt_in_word_o(),
      .tt_idle_o  (tt_idle),
      .tt_done_o  (tt_done),
      .tt_skip_o  (),
      .tt_fail_o  (),
      .tt_rec_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // word engine state, read to say where the hold window is
  int               tt_state;
  logic [   AW-1:0] tt_word;
  logic [WIDTH-1:0] tt_hold;
  logic             tt_abort;

  assign tt_state = int'(u_collar.u_core.g_tt.u_tt.state_q);
  assign tt_word  = u_collar.u_core.g_tt.u_tt.word_q;
  assign tt_hold  = u_collar.u_core.g_tt.u_tt.hold_q;
  assign tt_abort = u_collar.u_core.g_tt.u_tt.abort_q;

  // macro model
  // only the watched row is kept, and any other row reads as free data so that
  // every content of the other rows is covered with little state
  logic [WIDTH:0] watch_row_q;

  always_ff @(posedge clk_i) begin
    if (mem_rd.re) begin
      mem_rdata <= (mem_rd.addr == watch_row_i) ? watch_row_q : other_rdata_i;
    end
    if (mem_wr.we && mem_wr.addr == watch_row_i) begin
      watch_row_q <= mem_wr.data;
    end
  end

  // last engine write to the watched row
  logic             shadow_valid;
  logic [WIDTH-1:0] shadow_data;
  logic             watch_read;
  logic             watch_write;
  logic [WIDTH-1:0] watch_logical;
  logic             watch_window;

  assign watch_read = eng_re_i && eng_raddr_i == watch_row_i;
  assign watch_write = eng_we_i && eng_waddr_i == watch_row_i;
  assign watch_logical = to_logical(watch_row_q);
  assign watch_window  = tt_word == watch_row_i && (tt_state == S_R2 || tt_state == S_W2) && !tt_abort;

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

  // word bound: cycles since the last start or word report while a word is in progress
  logic [6:0] since_q;
  logic [1:0] rd_busy_q;
  logic [1:0] wr_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q   <= '0;
      rd_busy_q <= '0;
      wr_busy_q <= '0;
    end else begin
      if (tt_start_i || tt_done) begin
        since_q <= '0;
      end else if (!tt_idle && since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      rd_busy_q <= eng_re_i ? ((rd_busy_q == 2'(K - 1)) ? rd_busy_q : rd_busy_q + 1'b1) : '0;
      wr_busy_q <= eng_we_i ? ((wr_busy_q == 2'(K - 1)) ? wr_busy_q : wr_busy_q + 1'b1) : '0;
    end
  end

  // induction invariants
  logic           read_watch_q;
  logic           write_watch_q;
  logic [WIDTH:0] spare_now     [2];
  logic           spare_match;
  logic           rdata_match;
  logic           w1_hold_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_watch_q  <= 1'b0;
      write_watch_q <= 1'b0;
    end else begin
      read_watch_q  <= mem_rd.re && mem_rd.addr == watch_row_i;
      write_watch_q <= mem_wr.we && mem_wr.addr == watch_row_i;
    end
  end

  // a spare row write lands one cycle after the macro write
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      spare_now[k] = (u_collar.u_spare.pend_we_q && u_collar.u_spare.pend_sel_q == 1'(k)) ?
          u_collar.u_spare.pend_data_q : u_collar.u_spare.rows_q[k];
    end
  end

  assign spare_match = !shadow_valid
      || ((!(remap_i.row0_valid && remap_i.row0 == FUSE_ROW_W'(watch_row_i))
           || spare_now[0] == watch_row_q)
          && (!(remap_i.row1_valid && remap_i.row1 == FUSE_ROW_W'(watch_row_i))
              || spare_now[1] == watch_row_q));
  assign rdata_match = !(shadow_valid && read_watch_q && !write_watch_q) || mem_rdata == watch_row_q;
  assign w1_hold_match = !(shadow_valid && tt_word == watch_row_i && tt_state == S_W1 && !tt_abort)
      || tt_hold == shadow_data;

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
    assume (rst_ni || !(eng_re_i || eng_we_i || tt_start_i));
    assume (!tt_start_i || (tt_idle && transp_i));
    assume (transp_i || tt_idle);
    if (BOUND_MODE != 0) begin
      assume (!eng_re_i || rd_busy_q != 2'(K - 1));
      assume (!eng_we_i || wr_busy_q != 2'(K - 1));
    end
    if (BOUND_MODE == 2) begin
      assume (!(eng_we_i && eng_waddr_i == tt_word && tt_state != S_IDLE));
    end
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
      p_read_returns_last_write : assert (!expect_valid || eng_rdata == expect_data);
      p_read_reaches_macro : assert (!eng_re_i || (mem_rd.re && mem_rd.addr == eng_raddr_i));
      p_write_reaches_macro : assert (!eng_we_i || (mem_wr.we && mem_wr.addr == eng_waddr_i));
      p_row_holds_last_write :
      assert (!shadow_valid || watch_window || watch_logical == shadow_data);
      p_idle_row_holds_last_write :
      assert (!(shadow_valid && tt_idle) || watch_logical == shadow_data);
      p_window_row_holds_complement :
      assert (!(shadow_valid && watch_window) || watch_logical == ~shadow_data);
      p_window_hold_is_last_write :
      assert (!(shadow_valid && watch_window) || tt_hold == shadow_data);
      if (BOUND_MODE != 0) begin
        p_word_bound : assert (since_q <= 7'(BOUND));
      end
      p_spare_match : assert (spare_match);
      p_rdata_match : assert (rdata_match);
      p_w1_hold_match : assert (w1_hold_match);
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (expect_valid && u_collar.u_core.hold_hit);
      cover (expect_valid && u_collar.u_core.hold_hit && remap_i.col_valid
             && remap_i.row0_valid && remap_i.row0 == FUSE_ROW_W'(watch_row_i));
      if (BOUND_MODE != 2) begin
        cover (watch_window && watch_write);
        cover (u_collar.tt_done_o && u_collar.tt_skip_o);
      end
      if (BOUND_MODE != 0) begin
        cover (tt_done && since_q == 7'(BOUND));
      end
    end
  end
`else
  // the same properties for simulation
  /* verilator lint_off SYNCASYNCNET */
  a_read_returns_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watch_read && shadow_valid |=> eng_rdata == $past(
      shadow_data
  ));

  a_read_reaches_macro :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_re_i |-> mem_rd.re && mem_rd.addr == eng_raddr_i);

  a_write_reaches_macro :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_we_i |-> mem_wr.we && mem_wr.addr == eng_waddr_i);

  a_row_holds_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_valid && !watch_window |-> watch_logical == shadow_data);

  a_idle_row_holds_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_valid && tt_idle |-> watch_logical == shadow_data);

  a_window_row_holds_complement :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_valid && watch_window |-> watch_logical == ~shadow_data);

  a_window_hold_is_last_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_valid && watch_window |-> tt_hold == shadow_data);

  a_spare_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_match);

  a_rdata_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rdata_match);

  a_w1_hold_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w1_hold_match);

  if (BOUND_MODE != 0) begin : g_bound
    a_word_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) since_q <= 7'(BOUND));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
