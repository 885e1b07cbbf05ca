module cmb_tt_word #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 72,
    localparam int unsigned AW = cmb_pkg::addr_width(DEPTH)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        active_i,
    input  logic                                        start_i,
    input  logic                   [            AW-1:0] addr_i,
    input  logic                   [            AW-1:0] last_i,
    input  logic                                        stop_i,
    input  logic                                        eng_re_i,
    input  logic                   [            AW-1:0] eng_raddr_i,
    input  logic                                        eng_we_i,
    input  logic                   [            AW-1:0] eng_waddr_i,
    output logic                                        rd_offer_o,
    output logic                                        wr_offer_o,
    output logic                   [            AW-1:0] addr_o,
    output logic                   [         WIDTH-1:0] wdata_o,
    input  logic                   [         WIDTH-1:0] rdata_i,
    input  logic                                        col_valid_i,
    input  logic                   [cmb_pkg::COL_W-1:0] col_i,
    output logic                                        hold_hit_o,
    output logic                   [         WIDTH-1:0] hold_o,
    output logic                                        in_word_o,
    output logic                                        idle_o,
    output logic                                        done_o,
    output logic                                        skip_o,
    output logic                                        fail_o,
    output cmb_pkg::cmb_fail_rec_t                      rec_o
);

  import cmb_pkg::*;

  localparam int unsigned LEAVES = 1 << $clog2(WIDTH);
  localparam int unsigned MAX_ABORTS = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_R1,
    ST_CAPTURE,
    ST_W1,
    ST_R2,
    ST_W2
  } state_e;

  // lowest set bit and more-than-one flag, as a balanced tree
  function automatic logic [COL_W+1:0] scan_fails(logic [WIDTH-1:0] bits);
    logic [LEAVES-1:0]            any;
    logic [LEAVES-1:0]            multi;
    logic [LEAVES-1:0][COL_W-1:0] index;
    for (int unsigned i = 0; i < LEAVES; i++) begin
      any[i]   = (i < WIDTH) ? bits[i] : 1'b0;
      multi[i] = 1'b0;
      index[i] = COL_W'(i);
    end
    for (int unsigned step = 1; step < LEAVES; step = step * 2) begin
      for (int unsigned i = 0; i + step < LEAVES; i = i + 2 * step) begin
        multi[i] = multi[i] | multi[i+step] | (any[i] & any[i+step]);
        index[i] = any[i] ? index[i] : index[i+step];
        any[i]   = any[i] | any[i+step];
      end
    end
    return {any[0], multi[0], index[0]};
  endfunction

  state_e             state_q;
  state_e             state_d;
  logic   [   AW-1:0] word_q;
  logic   [   AW-1:0] word_d;
  logic   [      1:0] aborts_q;
  logic   [      1:0] aborts_d;
  logic   [WIDTH-1:0] hold_q;

  // port offers and acceptance
  // an engine write to the word is acted on one cycle later, and no offer is
  // made in that cycle, so the address compare stays off the state paths
  logic               rd_take;
  logic               wr_take;
  logic               abort_q;

  assign rd_offer_o = active_i && !abort_q && (state_q == ST_R1 || state_q == ST_R2);
  assign wr_offer_o = active_i && !abort_q && (state_q == ST_W1 || state_q == ST_W2);
  assign rd_take    = rd_offer_o && !eng_re_i;
  assign wr_take    = wr_offer_o && !eng_we_i;
  assign addr_o     = word_q;
  assign wdata_o    = (state_q == ST_W1) ? ~hold_q : hold_q;

  // aborts
  logic armed;
  logic abort;
  logic word_end;
  logic skip_end;
  logic last_word;

  assign armed = !abort_q && ((state_q == ST_R1 && rd_take)
                              || (state_q inside {ST_CAPTURE, ST_W1, ST_R2, ST_W2}));
  assign abort = abort_q && (state_q != ST_IDLE);
  assign skip_end = abort && (aborts_q == 2'(MAX_ABORTS - 1));
  assign word_end = skip_end || (state_q == ST_W2 && wr_take);
  assign last_word = (word_q == last_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= active_i && armed && eng_we_i && (eng_waddr_i == word_q);
    end
  end

  // word sequence
  always_comb begin
    state_d  = state_q;
    word_d   = word_q;
    aborts_d = aborts_q;

    if (!active_i) begin
      state_d = ST_IDLE;
    end else if (word_end) begin
      if (stop_i || last_word) begin
        state_d = ST_IDLE;
      end else begin
        state_d  = ST_R1;
        word_d   = word_q + 1'b1;
        aborts_d = '0;
      end
    end else if (abort) begin
      state_d  = stop_i ? ST_IDLE : ST_R1;
      aborts_d = aborts_q + 1'b1;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_d  = ST_R1;
            word_d   = addr_i;
            aborts_d = '0;
          end
        end
        ST_R1:      state_d = stop_i ? ST_IDLE : (rd_take ? ST_CAPTURE : ST_R1);
        ST_CAPTURE: state_d = stop_i ? ST_IDLE : ST_W1;
        ST_W1:      state_d = wr_take ? ST_R2 : (stop_i ? ST_IDLE : ST_W1);
        ST_R2:      state_d = rd_take ? ST_W2 : ST_R2;
        ST_W2:      state_d = ST_W2;
        default:    state_d = ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ST_IDLE;
      word_q   <= '0;
      aborts_q <= '0;
    end else begin
      state_q  <= state_d;
      word_q   <= word_d;
      aborts_q <= aborts_d;
    end
  end

  // holding register
  always_ff @(posedge clk_i) begin
    if (state_q == ST_CAPTURE) begin
      hold_q <= rdata_i;
    end
  end

  // hold window hit, decided at issue; in W1 before acceptance the macro
  // still holds the same word, so the window opens with the W1 offer
  logic hold_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_hit_q <= 1'b0;
    end else begin
      hold_hit_q <= active_i && eng_re_i && (eng_raddr_i == word_q) && !abort_q
                    && (state_q inside {ST_W1, ST_R2, ST_W2});
    end
  end

  assign hold_hit_o = hold_hit_q;
  assign hold_o     = hold_q;

  // R2 check: read capture, compare against ~D, scan
  logic             r2_pending_q;
  logic             r2_valid_q;
  logic [WIDTH-1:0] r2_word_q;
  logic [   AW-1:0] r2_row_q;
  logic             cmp_valid_q;
  logic [WIDTH-1:0] cmp_diff_q;
  logic [   AW-1:0] cmp_row_q;
  logic             any_fail;
  logic             multi_fail;
  logic [COL_W-1:0] low_bit;
  logic [COL_W-1:0] fail_col;
  logic             chk_fail_q;
  logic             chk_multi_q;
  logic [COL_W-1:0] chk_col_q;
  logic [   AW-1:0] chk_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_pending_q <= 1'b0;
      r2_valid_q   <= 1'b0;
      cmp_valid_q  <= 1'b0;
    end else begin
      r2_pending_q <= state_q == ST_R2 && rd_take;
      r2_valid_q   <= r2_pending_q;
      cmp_valid_q  <= r2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_R2) begin
      r2_row_q <= word_q;
    end
    if (r2_pending_q) begin
      r2_word_q <= rdata_i;
    end
    if (r2_valid_q) begin
      cmp_diff_q <= r2_word_q ^ ~hold_q;
      cmp_row_q  <= r2_row_q;
    end
  end

  always_comb begin
    {any_fail, multi_fail, low_bit} = scan_fails(cmp_diff_q);
    fail_col = low_bit;
    if (col_valid_i && col_i <= low_bit) begin
      fail_col = low_bit + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_fail_q  <= 1'b0;
      chk_multi_q <= 1'b0;
      chk_col_q   <= '0;
      chk_row_q   <= '0;
    end else if (cmp_valid_q) begin
      chk_fail_q  <= any_fail;
      chk_multi_q <= multi_fail;
      chk_col_q   <= any_fail ? fail_col : '0;
      chk_row_q   <= cmp_row_q;
    end
  end

  // word end report, three cycles after W2 so that the check of R2 is in
  logic [1:0] end_q;
  logic [1:0] end_skip_q;
  logic       done_q;
  logic       done_skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q       <= '0;
      end_skip_q  <= '0;
      done_q      <= 1'b0;
      done_skip_q <= 1'b0;
    end else begin
      end_q       <= {end_q[0], word_end};
      end_skip_q  <= {end_skip_q[0], skip_end};
      done_q      <= end_q[1];
      done_skip_q <= end_skip_q[1];
    end
  end

  assign in_word_o = state_q != ST_IDLE;
  assign idle_o = (state_q == ST_IDLE) && !end_q[0] && !end_q[1] && !done_q;
  assign done_o = done_q;
  assign skip_o = done_q && done_skip_q;
  assign fail_o = done_q && !done_skip_q && chk_fail_q;

  always_comb begin
    rec_o       = '0;
    rec_o.valid = done_q && !done_skip_q;
    rec_o.fail  = fail_o;
    rec_o.multi = fail_o && chk_multi_q;
    rec_o.row   = ROW_W'(chk_row_q);
    rec_o.col   = chk_col_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o && active_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_offer_o && wr_offer_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {ST_R2, ST_W2} |-> active_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_end |-> !end_q[0] && !end_q[1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) r2_pending_q |-> !cmp_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_hit_o |-> $past(eng_re_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_take |-> !eng_we_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_take |-> !eng_re_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !(skip_o && fail_o));
`endif

endmodule
