module cmb_check #(
    parameter int unsigned WIDTH = 72
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             rd_valid_i,
    input  logic                                             phys_i,
    input  cmb_pkg::cmb_bg_e                                 bg_i,
    input  logic                                             pol_i,
    input  logic                   [     cmb_pkg::ROW_W-1:0] row_i,
    input  logic                   [    cmb_pkg::ELEM_W-1:0] elem_i,
    input  logic                   [     cmb_pkg::OPI_W-1:0] opi_i,
    input  logic                                             col_valid_i,
    input  logic                   [     cmb_pkg::COL_W-1:0] col_i,
    input  logic                   [                WIDTH:0] word_i,
    input  logic                   [cmb_pkg::MAX_PWIDTH-1:0] cmp_mask_i,
    input  logic                                             clr_i,
    input  logic                                             cap_load_i,
    output cmb_pkg::cmb_fail_rec_t                           rec_o,
    output cmb_pkg::cmb_cap_data_t                           cap_o,
    output logic                                             fail_flag_o,
    output logic                   [cmb_pkg::FAIL_CNT_W-1:0] fail_cnt_o
);

  import cmb_pkg::*;

  localparam int unsigned PWIDTH = WIDTH + 1;
  localparam int unsigned LEAVES = 1 << COL_W;

  typedef struct packed {
    logic              phys;
    cmb_bg_e           bg;
    logic              pol;
    logic [ROW_W-1:0]  row;
    logic [ELEM_W-1:0] elem;
    logic [OPI_W-1:0]  opi;
    logic              col_valid;
    logic [COL_W-1:0]  col;
  } read_info_t;

  // what the capture needs to rebuild the expected word
  typedef struct packed {
    logic    phys;
    cmb_bg_e bg;
    logic    pol;
    logic    row_lsb;
  } pattern_t;

  typedef struct packed {
    pattern_t       pattern;
    logic [WIDTH:0] diff;
  } delay_t;

  function automatic logic [WIDTH:0] expected_word(pattern_t pattern);
    logic [WIDTH:0] word;
    for (int unsigned j = 0; j < PWIDTH; j++) begin
      word[j] = pattern.pol ^ bg_bit(pattern.bg, pattern.row_lsb, j);
    end
    if (!pattern.phys) begin
      word[WIDTH] = 1'b0;
    end
    return word;
  endfunction

  // lowest set bit and more-than-one flag, as a balanced tree
  function automatic logic [COL_W+1:0] scan_fails(logic [WIDTH:0] bits);
    logic [LEAVES-1:0]            any;
    logic [LEAVES-1:0]            multi;
    logic [LEAVES-1:0][COL_W-1:0] index;
    for (int unsigned i = 0; i < LEAVES; i++) begin
      any[i]   = (i < PWIDTH) ? bits[i] : 1'b0;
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

  // mask register
  logic [WIDTH:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      mask_q <= cmp_mask_i[WIDTH:0];
    end
  end

  if (PWIDTH < MAX_PWIDTH) begin : g_mask_unused
    logic unused_mask;
    assign unused_mask = ^cmp_mask_i[MAX_PWIDTH-1:PWIDTH];
  end

  // read capture
  logic                 read_valid_q;
  read_info_t           read_info_q;
  logic       [WIDTH:0] read_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    read_info_q <= '{
        phys: phys_i,
        bg: bg_i,
        pol: pol_i,
        row: row_i,
        elem: elem_i,
        opi: opi_i,
        col_valid: col_valid_i,
        col: col_i
    };
    read_word_q <= word_i;
  end

  // compare
  logic                 cmp_valid_q;
  read_info_t           cmp_info_q;
  logic       [WIDTH:0] cmp_diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= read_valid_q;
    end
  end

  pattern_t read_pattern;
  pattern_t cmp_pattern;

  assign read_pattern = '{
          phys: read_info_q.phys,
          bg: read_info_q.bg,
          pol: read_info_q.pol,
          row_lsb: read_info_q.row[0]
      };

  always_ff @(posedge clk_i) begin
    cmp_info_q <= read_info_q;
    cmp_diff_q <= read_word_q ^ expected_word(read_pattern);
  end

  // record
  logic          [  WIDTH:0] fails;
  logic                      any_fail;
  logic                      multi_fail;
  logic          [COL_W-1:0] low_bit;
  logic          [COL_W-1:0] fail_col;
  cmb_fail_rec_t             rec_q;

  always_comb begin
    fails = cmp_diff_q & ~mask_q;
    if (!cmp_info_q.phys) begin
      fails[WIDTH] = 1'b0;
    end
    {any_fail, multi_fail, low_bit} = scan_fails(fails);
    fail_col = low_bit;
    if (!cmp_info_q.phys && cmp_info_q.col_valid && cmp_info_q.col <= low_bit) begin
      fail_col = low_bit + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
    end else begin
      rec_q.valid <= cmp_valid_q;
      rec_q.fail  <= cmp_valid_q && any_fail;
      rec_q.multi <= cmp_valid_q && multi_fail;
      rec_q.row   <= cmp_info_q.row;
      rec_q.col   <= (cmp_valid_q && any_fail) ? fail_col : '0;
      rec_q.elem  <= cmp_info_q.elem;
      rec_q.opi   <= cmp_info_q.opi;
    end
  end

  assign rec_o = rec_q;

  // capture delay line, aligned so that entry CAP_LAT is the record seen CAP_LAT cycles ago
  delay_t [CAP_LAT:0] delay_q;

  assign cmp_pattern = '{
          phys: cmp_info_q.phys,
          bg: cmp_info_q.bg,
          pol: cmp_info_q.pol,
          row_lsb: cmp_info_q.row[0]
      };

  always_ff @(posedge clk_i) begin
    delay_q[0] <= '{pattern: cmp_pattern, diff: cmp_diff_q};
    for (int unsigned k = 1; k <= CAP_LAT; k++) begin
      delay_q[k] <= delay_q[k-1];
    end
  end

  // capture register
  logic [WIDTH:0] cap_expected;
  cmb_cap_data_t cap_q;

  assign cap_expected = expected_word(delay_q[CAP_LAT].pattern);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= '0;
    end else if (cap_load_i) begin
      cap_q.expected <= MAX_PWIDTH'(cap_expected);
      cap_q.read     <= MAX_PWIDTH'(cap_expected ^ delay_q[CAP_LAT].diff);
    end
  end

  assign cap_o = cap_q;

  // sticky flag and count
  logic                  flag_q;
  logic [FAIL_CNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q  <= 1'b0;
      count_q <= '0;
    end else if (clr_i) begin
      flag_q  <= 1'b0;
      count_q <= '0;
    end else if (rec_q.fail) begin
      flag_q <= 1'b1;
      if (count_q != '1) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign fail_flag_o = flag_q;
  assign fail_cnt_o  = count_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.fail |-> rec_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.multi |-> rec_o.fail);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.fail |-> int'(rec_o.col) < int'(PWIDTH));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.valid |-> $past(rd_valid_i, 3));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_load_i |-> $past(
      rec_o.fail, CAP_LAT
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_flag_o == (fail_cnt_o != '0));
`endif

endmodule
