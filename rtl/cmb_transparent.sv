module cmb_transparent #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NH = CFG.num_hist,
    localparam int unsigned AW = cmb_pkg::addr_width(CFG.hist_depth)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  sweep_i,
    input  logic                   [   4:0]       target_i,
    input  logic                                  target_go_i,
    output logic                                  target_pending_o,
    input  logic                   [AW-1:0]       lo_i,
    input  logic                   [AW-1:0]       hi_i,
    input  logic                                  mem_ready_i,
    input  logic                   [NH-1:0]       block_i,
    output logic                   [NH-1:0]       sel_o,
    output logic                   [NH-1:0]       tt_start_o,
    output logic                   [AW-1:0]       tt_addr_o,
    output logic                   [AW-1:0]       tt_last_o,
    output logic                   [NH-1:0]       tt_stop_o,
    input  logic                   [NH-1:0]       tt_idle_i,
    input  logic                   [NH-1:0]       tt_done_i,
    input  logic                   [NH-1:0]       tt_skip_i,
    input  logic                   [NH-1:0]       tt_fail_i,
    input  cmb_pkg::cmb_fail_rec_t [NH-1:0]       tt_rec_i,
    output logic                                  active_o,
    output logic                   [   4:0]       macro_o,
    output logic                   [AW-1:0]       word_o,
    output logic                   [NH-1:0][15:0] passes_o,
    output logic                   [NH-1:0][ 7:0] skips_o,
    output logic                   [NH-1:0][ 7:0] fails_o,
    output logic                                  fail_evt_o,
    output logic                                  pass_evt_o,
    output logic                                  pass_start_o,
    output cmb_pkg::cmb_fail_rec_t                rec_o,
    output logic                   [   4:0]       rec_macro_o
);

  import cmb_pkg::*;

  localparam int unsigned IDX_W = (NH > 1) ? $clog2(NH) : 1;
  localparam int unsigned PADDED = 1 << IDX_W;

  typedef enum logic [2:0] {
    ST_OFF,
    ST_PICK,
    ST_SELECT,
    ST_START,
    ST_RUN
  } state_e;

  function automatic logic [IDX_W-1:0] next_macro(logic [IDX_W-1:0] idx);
    return (int'(idx) == int'(NH) - 1) ? '0 : idx + 1'b1;
  endfunction

  state_e             state_q;
  logic   [IDX_W-1:0] macro_q;
  logic   [   AW-1:0] word_q;
  logic   [   AW-1:0] lo_q;
  logic   [   AW-1:0] hi_q;
  logic               pass_done_q;
  logic               target_pending_q;
  logic   [IDX_W-1:0] target_q;
  logic   [   NH-1:0] sel_q;
  logic               start_q;

  logic               run_en;
  logic               target_ok;
  logic               cur_blocked;
  logic               cur_idle;
  logic               cur_done;
  logic               last_done;
  logic               stop_req;

  assign run_en    = sweep_i && mem_ready_i;
  assign target_ok = target_go_i && run_en && (int'(target_i) < int'(NH));
  // indexed reads take power-of-two vectors
  logic [PADDED-1:0] block_padded;
  logic [PADDED-1:0] idle_padded;
  logic [PADDED-1:0] done_padded;

  assign block_padded = PADDED'(block_i);
  assign idle_padded  = PADDED'(tt_idle_i);
  assign done_padded  = PADDED'(tt_done_i);

  assign cur_blocked  = block_padded[macro_q];
  assign cur_idle     = idle_padded[macro_q];
  assign cur_done     = (state_q == ST_RUN) && done_padded[macro_q];
  assign last_done    = cur_done && (word_q == hi_q);
  assign stop_req     = !run_en || cur_blocked || target_pending_q;

  // sweep sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= ST_OFF;
      macro_q          <= '0;
      word_q           <= '0;
      lo_q             <= '0;
      hi_q             <= '0;
      pass_done_q      <= 1'b0;
      target_pending_q <= 1'b0;
      target_q         <= '0;
      sel_q            <= '0;
      start_q          <= 1'b0;
    end else begin
      start_q <= 1'b0;

      if (target_ok) begin
        target_pending_q <= 1'b1;
        target_q         <= IDX_W'(target_i);
      end else if (!run_en) begin
        target_pending_q <= 1'b0;
      end

      case (state_q)
        ST_OFF: begin
          if (run_en) begin
            state_q <= ST_PICK;
          end
        end

        // the status word shows the first word of the next pass between macros
        ST_PICK: begin
          word_q <= lo_i;
          if (!run_en) begin
            state_q <= ST_OFF;
          end else if (target_pending_q) begin
            macro_q <= target_q;
            if (!target_ok) begin
              target_pending_q <= 1'b0;
            end
          end else if (cur_blocked) begin
            macro_q <= next_macro(macro_q);
          end else begin
            sel_q[macro_q] <= 1'b1;
            lo_q           <= lo_i;
            hi_q           <= hi_i;
            word_q         <= lo_i;
            pass_done_q    <= 1'b0;
            state_q        <= ST_SELECT;
          end
        end

        // one cycle for the mode to reach the collar before the start
        // a stop before the start drops the pick as a stop before W1 drops the word
        ST_SELECT: begin
          if (stop_req) begin
            sel_q   <= '0;
            state_q <= ST_PICK;
          end else begin
            start_q <= 1'b1;
            state_q <= ST_START;
          end
        end

        ST_START: begin
          if (stop_req) begin
            sel_q   <= '0;
            state_q <= ST_PICK;
          end else begin
            state_q <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (last_done) begin
            pass_done_q <= 1'b1;
          end else if (cur_done) begin
            word_q <= word_q + 1'b1;
          end
          if (cur_idle) begin
            sel_q  <= '0;
            word_q <= lo_i;
            if (pass_done_q) begin
              macro_q <= next_macro(macro_q);
              state_q <= ST_PICK;
            end else if (!run_en) begin
              state_q <= ST_OFF;
            end else begin
              if (cur_blocked && !target_pending_q) begin
                macro_q <= next_macro(macro_q);
              end
              state_q <= ST_PICK;
            end
          end
        end

        default: state_q <= ST_OFF;
      endcase
    end
  end

  always_comb begin
    tt_start_o = '0;
    tt_stop_o  = '0;
    if (start_q) begin
      tt_start_o[macro_q] = !stop_req;
    end
    if (state_q == ST_RUN) begin
      tt_stop_o[macro_q] = stop_req;
    end
  end

  assign sel_o            = sel_q;
  assign tt_addr_o        = lo_q;
  assign tt_last_o        = hi_q;
  assign active_o         = (state_q != ST_OFF);
  assign macro_o          = 5'(macro_q);
  assign pass_start_o     = start_q && !stop_req;
  assign word_o           = word_q;
  assign target_pending_o = target_pending_q;

  // per-macro counts, saturating
  logic [NH-1:0][15:0] passes_q;
  logic [NH-1:0][ 7:0] skips_q;
  logic [NH-1:0][ 7:0] fails_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q <= '0;
      skips_q  <= '0;
      fails_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NH; i++) begin
        if (last_done && int'(macro_q) == int'(i) && passes_q[i] != '1) begin
          passes_q[i] <= passes_q[i] + 1'b1;
        end
        if (tt_done_i[i] && tt_skip_i[i] && skips_q[i] != '1) begin
          skips_q[i] <= skips_q[i] + 1'b1;
        end
        if (tt_done_i[i] && tt_fail_i[i] && fails_q[i] != '1) begin
          fails_q[i] <= fails_q[i] + 1'b1;
        end
      end
    end
  end

  assign passes_o = passes_q;
  assign skips_o  = skips_q;
  assign fails_o  = fails_q;

  // analyzer lane and events
  logic                fail_evt_q;
  logic                pass_evt_q;
  cmb_fail_rec_t       rec_q;
  logic          [4:0] rec_macro_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_evt_q  <= 1'b0;
      pass_evt_q  <= 1'b0;
      rec_q       <= '0;
      rec_macro_q <= '0;
    end else begin
      fail_evt_q <= |(tt_done_i & tt_fail_i);
      pass_evt_q <= last_done;
      rec_q      <= '0;
      for (int unsigned i = 0; i < NH; i++) begin
        if (tt_done_i[i] && tt_fail_i[i]) begin
          rec_q       <= tt_rec_i[i];
          rec_macro_q <= 5'(i);
        end
      end
    end
  end

  assign fail_evt_o  = fail_evt_q;
  assign pass_evt_o  = pass_evt_q;
  assign rec_o       = rec_q;
  assign rec_macro_o = rec_macro_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tt_done_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tt_start_o & ~sel_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tt_start_o & ~tt_idle_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sel_o & ~tt_idle_i) != '0 |=> sel_o == $past(
      sel_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tt_done_i & ~sel_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(macro_q) < int'(NH));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.fail |-> fail_evt_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) target_pending_o |-> $past(run_en));

  // no start under a stop, and a block stops the word in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tt_start_o & block_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tt_start_o != '0 |-> !stop_req);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start_o == (tt_start_o != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sel_o & ~tt_idle_i & block_i & ~tt_stop_o) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {ST_SELECT, ST_START} && stop_req |=> state_q == ST_PICK && sel_o == '0);
`endif

endmodule
