module fv_sweep #(
    localparam int unsigned NH = 4,
    localparam int unsigned AW = 3
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          sweep_i,
    input logic [   4:0] target_i,
    input logic          target_go_i,
    input logic [AW-1:0] lo_i,
    input logic [AW-1:0] hi_i,
    input logic          mem_ready_i,
    input logic [NH-1:0] block_i,
    input logic [NH-1:0] word_end_i,
    input logic [NH-1:0] leave_i,
    input logic [NH-1:0] skip_i,
    input logic [NH-1:0] fail_i
);

  import cmb_pkg::*;

  localparam cmb_cfg_t CFG = '{
      num_hist: NH,
      num_hash: 0,
      num_huff: 0,
      hist_depth: 8,
      hash_depth: 8,
      huff_depth: 8,
      hist_width: 4,
      hash_width: 4,
      huff_width: 4,
      max_active: 1,
      fail_store: 8,
      prog_depth: 16,
      idcode: 32'h1CB0_0001
  };

  // tester states as numbered in the RTL
  localparam int S_OFF = 0;
  localparam int S_PICK = 1;
  localparam int S_SELECT = 2;
  localparam int S_START = 3;
  localparam int S_RUN = 4;

  logic          [NH-1:0]       sel;
  logic          [NH-1:0]       tt_start;
  logic          [NH-1:0]       tt_stop;
  logic          [NH-1:0]       tt_idle;
  logic          [NH-1:0]       tt_done;
  cmb_fail_rec_t [NH-1:0]       tt_rec;
  logic                         target_pending;
  logic                         pass_start;
  logic          [NH-1:0][15:0] passes;

  // the proof reads no counts, events or records
  /* verilator lint_off PINCONNECTEMPTY */
  cmb_transparent #(
      .CFG(CFG)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_i         (sweep_i),
      .target_i        (target_i),
      .target_go_i     (target_go_i),
      .target_pending_o(target_pending),
      .lo_i            (lo_i),
      .hi_i            (hi_i),
      .mem_ready_i     (mem_ready_i),
      .block_i         (block_i),
      .sel_o           (sel),
      .tt_start_o      (tt_start),
      .tt_addr_o       (),
      .tt_last_o       (),
      .tt_stop_o       (tt_stop),
      .tt_idle_i       (tt_idle),
      .tt_done_i       (tt_done),
      .tt_skip_i       (skip_i),
      .tt_fail_i       (fail_i),
      .tt_rec_i        (tt_rec),
      .active_o        (),
      .macro_o         (),
      .word_o          (),
      .passes_o        (passes),
      .skips_o         (),
      .fails_o         (),
      .fail_evt_o      (),
      .pass_evt_o      (),
      .pass_start_o    (pass_start),
      .rec_o           (),
      .rec_macro_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tt_rec = '0;

  // word engines
  // An engine may leave in any cycle after a stop or a word end and reports word ends only while
  // busy, so its timing is left free.
  logic [NH-1:0] busy_q;
  logic [NH-1:0] stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      stopped_q <= '0;
    end else begin
      for (int i = 0; i < int'(NH); i++) begin
        if (tt_start[i]) begin
          busy_q[i]    <= 1'b1;
          stopped_q[i] <= 1'b0;
        end else if (busy_q[i] && leave_i[i] && (stopped_q[i] || tt_done[i])) begin
          busy_q[i] <= 1'b0;
        end
        if (busy_q[i] && tt_stop[i]) begin
          stopped_q[i] <= 1'b1;
        end
      end
    end
  end

  assign tt_idle = ~busy_q;
  assign tt_done = busy_q & word_end_i;

  // tester state
  int                    state;
  logic [$clog2(NH)-1:0] macro;
  logic [        NH-1:0] macro_sel;

  assign state     = int'(u_sweep.state_q);
  assign macro     = u_sweep.macro_q;
  assign macro_sel = NH'(1) << macro;

  // a pass is counted only after a start on its macro
  logic [NH-1:0] started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      for (int i = 0; i < int'(NH); i++) begin
        if (tt_start[i]) begin
          started_q[i] <= 1'b1;
        end else if (state != S_RUN) begin
          started_q[i] <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // environment
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started);
    assume ((word_end_i & (word_end_i - 1'b1)) == '0);
  end

  // proved properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_no_start_blocked : assert ((tt_start & block_i) == '0);
      p_no_start_stopped : assert (tt_start == '0 || (sweep_i && mem_ready_i && !target_pending));
      p_pass_start : assert (pass_start == (tt_start != '0));
      p_block_stops : assert ((sel & ~tt_idle & block_i & ~tt_stop) == '0);
      p_start_selected : assert ((tt_start & ~sel) == '0 && (tt_start & ~tt_idle) == '0);
      p_busy_selected : assert ((busy_q & ~sel) == '0);
      p_state_known : assert (state <= S_RUN && int'(macro) < int'(NH));
      p_sel_state :
      assert (sel == ((state == S_SELECT || state == S_START || state == S_RUN) ? macro_sel : '0));
      p_busy_run : assert (busy_q == '0 || (state == S_RUN && busy_q == macro_sel));
      p_start_state : assert (!u_sweep.start_q || state == S_START);
      p_start_before_run : assert (state != S_RUN || started_q == macro_sel);
      p_count_started : assert (!u_sweep.last_done || started_q == macro_sel);
      p_done_started : assert ((tt_done & ~started_q) == '0);
    end
  end

  // reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (state == S_SELECT && block_i[macro]);
      cover (state == S_START && u_sweep.start_q && block_i[macro]);
      cover (state == S_START && u_sweep.start_q && target_pending);
      cover (state == S_START && u_sweep.start_q && !sweep_i);
      cover (u_sweep.last_done);
    end
  end
`endif

endmodule
