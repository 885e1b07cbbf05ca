module cmb_sched #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    localparam int unsigned NM = cmb_pkg::num_macros(CFG)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic post_en_i,
    input logic fuse_done_i,
    input logic [cmb_pkg::BUDGET_W-1:0] budget_i,
    input logic sw_start_i,
    input cmb_pkg::cmb_run_req_t sw_run_i,
    input logic [cmb_pkg::MAX_PWIDTH-1:0] sw_cmp_mask_i,
    input logic sw_abort_i,
    input logic release_i,
    output logic march_start_o,
    output cmb_pkg::cmb_run_req_t march_run_o,
    output logic [cmb_pkg::MAX_PWIDTH-1:0] march_cmp_mask_o,
    output logic march_abort_o,
    input logic march_busy_i,
    input logic march_done_i,
    input logic march_fail_i,
    input logic march_software_i,
    input logic ana_busy_i,
    input logic [NM-1:0] tt_busy_i,
    output logic [NM-1:0] hold_mask_o,
    output logic post_busy_o,
    output logic post_fail_o,
    output logic post_done_evt_o,
    output logic mem_ready_o,
    output logic wait_release_o,
    output logic sw_busy_o,
    output logic start_ok_o
);

  import cmb_pkg::*;

  localparam int unsigned IDX_W = (NM > 1) ? $clog2(NM) : 1;
  localparam int unsigned POS_W = $clog2(NM + 1);

  typedef logic [NM-1:0][IDX_W-1:0] order_t;

  // deepest class first, lowest index first among equal depths
  function automatic order_t post_order(cmb_cfg_t cfg);
    order_t order;
    logic [NM-1:0] taken;
    logic [IDX_W-1:0] best;
    int unsigned best_depth;
    logic found;
    order = '0;
    taken = '0;
    for (int unsigned k = 0; k < NM; k++) begin
      best       = '0;
      best_depth = 0;
      found      = 1'b0;
      for (int unsigned m = 0; m < NM; m++) begin
        if (!taken[m] && (!found || macro_depth(cfg, m) > best_depth)) begin
          best       = IDX_W'(m);
          best_depth = macro_depth(cfg, m);
          found      = 1'b1;
        end
      end
      taken[best] = 1'b1;
      order[k]    = best;
    end
    return order;
  endfunction

  localparam order_t ORDER = post_order(CFG);

  typedef enum logic [2:0] {
    SCHED_FUSE,
    SCHED_LOAD,
    SCHED_ISSUE,
    SCHED_RUN,
    SCHED_SETTLE,
    SCHED_WAIT_RELEASE,
    SCHED_READY
  } sched_state_e;

  sched_state_e state_q;
  logic [POS_W-1:0] pos_q;
  logic [NM-1:0] wave_mask_q;
  logic fail_acc_q;

  logic [BUDGET_W-1:0] budget;
  logic [31:0] wave_end;
  logic [NM-1:0] order_sel;
  logic [NM-1:0] wave_mask;
  cmb_run_req_t auto_run;

  logic issue;
  logic sw_take;
  logic sw_launch;
  logic sw_pending_q;
  logic [NM-1:0] hold_mask_q;
  logic abort_req;
  logic abort_hold_q;
  logic march_start_q;
  cmb_run_req_t march_run_q;
  logic [MAX_PWIDTH-1:0] march_cmp_mask_q;
  logic march_abort_q;
  logic sw_active_q;
  logic start_ok_q;

  logic post_fail_q;
  logic post_done_evt_q;
  logic mem_ready_q;

  // cycles from the analyzer going idle to the fence update
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = 2;
  logic [SETTLE_W-1:0] settle_q;

  // wave composition
  always_comb begin
    if (budget_i == '0 || 32'(budget_i) > CFG.max_active) begin
      budget = BUDGET_W'(CFG.max_active);
    end else begin
      budget = budget_i;
    end
    wave_end = 32'(pos_q) + 32'(budget);
  end

  for (genvar i = 0; i < NM; i++) begin : g_order
    localparam int unsigned POSITION = i;
    assign order_sel[i] = (POSITION >= 32'(pos_q)) && (POSITION < wave_end);
    assign wave_mask[ORDER[i]] = order_sel[i];
  end

  always_comb begin
    auto_run              = '0;
    auto_run.mask[NM-1:0] = wave_mask_q;
    auto_run.builtin      = 1'b1;
    auto_run.addr_hi      = '1;
  end

  // POST sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SCHED_FUSE;
      pos_q           <= '0;
      wave_mask_q     <= '0;
      fail_acc_q      <= 1'b0;
      post_fail_q     <= 1'b0;
      post_done_evt_q <= 1'b0;
      mem_ready_q     <= 1'b0;
      settle_q        <= '0;
    end else begin
      post_done_evt_q <= 1'b0;
      unique case (state_q)
        SCHED_FUSE: begin
          if (fuse_done_i) begin
            state_q <= post_en_i ? SCHED_LOAD : SCHED_WAIT_RELEASE;
          end
        end
        SCHED_LOAD: begin
          wave_mask_q <= wave_mask;
          pos_q       <= (wave_end >= NM) ? POS_W'(NM) : wave_end[POS_W-1:0];
          state_q     <= SCHED_ISSUE;
        end
        SCHED_ISSUE: begin
          if (!march_busy_i && !ana_busy_i) begin
            state_q <= SCHED_RUN;
          end
        end
        SCHED_RUN: begin
          if (march_done_i) begin
            if (pos_q == POS_W'(NM)) begin
              state_q    <= SCHED_SETTLE;
              settle_q   <= SETTLE_W'(SETTLE_CYCLES);
              fail_acc_q <= fail_acc_q || march_fail_i;
            end else begin
              state_q    <= SCHED_LOAD;
              fail_acc_q <= fail_acc_q || march_fail_i;
            end
          end
        end
        // the last wave's verdicts and the fences that follow them land before mem_ready
        SCHED_SETTLE: begin
          if (!ana_busy_i) begin
            if (settle_q == '0) begin
              state_q         <= SCHED_READY;
              post_fail_q     <= fail_acc_q;
              post_done_evt_q <= 1'b1;
              mem_ready_q     <= 1'b1;
            end else begin
              settle_q <= settle_q - SETTLE_W'(1);
            end
          end
        end
        SCHED_WAIT_RELEASE: begin
          if (release_i) begin
            state_q         <= SCHED_READY;
            post_done_evt_q <= 1'b1;
            mem_ready_q     <= 1'b1;
          end
        end
        SCHED_READY: ;
      endcase
    end
  end

  assign issue = (state_q == SCHED_ISSUE) && !march_busy_i && !ana_busy_i;

  // software runs
  assign sw_take = sw_start_i && start_ok_q;

  // an accepted start waits for the analyzer to finish the previous run and for the
  // transparent tester to leave the run's macros, which it does only at a word boundary
  assign sw_launch = sw_pending_q && !ana_busy_i && ((tt_busy_i & hold_mask_q) == '0);
  assign abort_req = sw_abort_i && sw_active_q && !march_done_i;

  // start_ok is registered to keep the engine busy flag off the register file's accept path,
  // so it rises one cycle after busy falls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_active_q   <= 1'b0;
      sw_pending_q  <= 1'b0;
      hold_mask_q   <= '0;
      abort_hold_q  <= 1'b0;
      march_abort_q <= 1'b0;
      start_ok_q    <= 1'b0;
    end else begin
      start_ok_q <= (state_q == SCHED_WAIT_RELEASE || state_q == SCHED_READY) && !sw_take &&
          !(sw_active_q && !march_done_i) && !march_busy_i;
      sw_pending_q <= (sw_take || sw_pending_q) && !sw_launch;
      if (sw_take) begin
        hold_mask_q <= sw_run_i.mask[NM-1:0];
      end else if (sw_launch) begin
        hold_mask_q <= '0;
      end

      // the engine ignores an abort before its start, so an abort of a waiting run is held
      // until the cycle after the launch
      abort_hold_q  <= (abort_hold_q || abort_req) && (sw_take || sw_pending_q);
      march_abort_q <= (abort_req || abort_hold_q) && !(sw_take || sw_pending_q);
      if (sw_take) begin
        sw_active_q <= 1'b1;
      end else if (march_done_i) begin
        sw_active_q <= 1'b0;
      end
    end
  end

  // march engine request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      march_start_q <= 1'b0;
    end else begin
      march_start_q <= issue || sw_launch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sw_take) begin
      march_run_q          <= sw_run_i;
      march_run_q.software <= 1'b1;
      march_cmp_mask_q     <= sw_cmp_mask_i;
    end else if (issue) begin
      march_run_q      <= auto_run;
      march_cmp_mask_q <= '0;
    end
  end

  assign march_start_o = march_start_q;
  assign march_run_o = march_run_q;
  assign march_cmp_mask_o = march_cmp_mask_q;
  assign march_abort_o = march_abort_q;

  // status
  assign post_busy_o = (state_q == SCHED_FUSE) || (state_q == SCHED_LOAD) ||
      (state_q == SCHED_ISSUE) || (state_q == SCHED_RUN) || (state_q == SCHED_SETTLE);
  assign post_fail_o = post_fail_q;
  assign post_done_evt_o = post_done_evt_q;
  assign mem_ready_o = mem_ready_q;
  assign wait_release_o = (state_q == SCHED_WAIT_RELEASE);
  assign sw_busy_o = sw_active_q;
  assign start_ok_o = start_ok_q;
  assign hold_mask_o = hold_mask_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_no_start_while_busy :
  assert property (march_start_o |-> !march_busy_i);

  a_no_start_while_analyzing :
  assert property (march_start_o |-> !ana_busy_i);

  a_pending_software :
  assert property (sw_pending_q |-> sw_busy_o && !march_busy_i);

  a_start_one_cycle :
  assert property (march_start_o |=> !march_start_o);

  a_sw_start_allowed :
  assert property (sw_start_i |-> start_ok_o);

  a_abort_only_software :
  assert property (march_abort_o |-> sw_busy_o);

  a_auto_run_in_post :
  assert property (march_start_o && !march_run_o.software |-> post_busy_o && !sw_busy_o);

  a_done_source :
  assert property (march_done_i && sw_busy_o |-> march_software_i);

  a_post_done_source :
  assert property (march_done_i && state_q == SCHED_RUN |-> !march_software_i);

  a_mem_ready_stays :
  assert property (mem_ready_o |=> mem_ready_o);

  a_done_evt_one_cycle :
  assert property (post_done_evt_o |=> !post_done_evt_o);

  a_done_evt_ready :
  assert property (post_done_evt_o |-> mem_ready_o && !post_busy_o);

  a_ready_not_busy :
  assert property (mem_ready_o |-> !post_busy_o && !wait_release_o);

  a_wave_not_empty :
  assert property (state_q == SCHED_ISSUE |-> wave_mask_q != '0);
`endif

endmodule
