module cmb_march_order
  import cmb_pkg::*;
#(
    parameter int unsigned NM = 24
) (
    input  logic                               clk_i,
    // disable iff in the assertions reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               start_i,
    input  logic                               software_i,
    input  logic                               stop_mode_i,
    input  logic          [        SKIP_W-1:0] skip_i,
    input  logic                               active_i,
    input  logic          [            NM-1:0] mask_i,
    input  cmb_fail_rec_t [            NM-1:0] rec_i,
    input  cmb_cap_data_t [            NM-1:0] cap_i,
    output logic                               halt_o,
    output logic          [            NM-1:0] cap_load_o,
    output logic                               fail_o,
    output logic                               stopped_o,
    output logic          [RUN_FAIL_CNT_W-1:0] run_fails_o,
    output cmb_capture_t                       capture_o
);

  localparam int unsigned CNT_W = $clog2(NM + 1);
  localparam int unsigned LEVELS = $clog2(NM);
  localparam int unsigned INFO_W = ROW_W + ELEM_W + OPI_W;
  // register stages from the select (one cycle after the recurrence) to the load
  localparam int unsigned LOAD_STAGES = CAP_LAT - 3;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [INFO_W-1:0] info_t;

  if (CAP_LAT < 4) begin : g_cap_lat_check
    $error("cmb_march_order needs CAP_LAT of at least 4");
  end

  // stage 1, registered fail vector
  logic          [            NM-1:0]         rec_fail;
  info_t                                      rec_info;
  logic          [            NM-1:0]         fail1_q;
  info_t                                      info1_q;

  // stage 2, prefix counts
  count_t        [            NM-1:0]         inclusive;
  logic          [            NM-1:0]         fail2_q;
  count_t        [            NM-1:0]         prefix2_q;
  count_t                                     count2_q;
  info_t                                      info2_q;

  // stage 3, remaining skip
  logic          [        SKIP_W-1:0]         remain_q;
  logic                                       found_q;
  logic                                       hit;
  logic          [  RUN_FAIL_CNT_W:0]         count_sum;
  logic          [  RUN_FAIL_CNT_W:0]         stop_sum;
  logic          [RUN_FAIL_CNT_W-1:0]         run_fails_q;
  logic                                       stopped_q;
  logic                                       any_fail_q;
  logic                                       hit3_q;
  logic          [            NM-1:0]         fail3_q;
  count_t        [            NM-1:0]         prefix3_q;
  count_t                                     remain3_q;
  info_t                                      info3_q;

  // capture load and data
  logic          [            NM-1:0]         select;
  logic          [   LOAD_STAGES-1:0][NM-1:0] load_q;
  info_t         [   LOAD_STAGES-1:0]         load_info_q;
  logic          [   MACRO_IDX_W-1:0]         load_macro;
  logic                                       pend_q;
  logic          [            NM-1:0]         pend_sel_q;
  logic          [   MACRO_IDX_W-1:0]         pend_macro_q;
  info_t                                      pend_info_q;
  cmb_cap_data_t                              cap_word;
  cmb_capture_t                               capture_q;

  // fail vector
  always_comb begin
    rec_info = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      rec_fail[m] = active_i && mask_i[m] && rec_i[m].valid && rec_i[m].fail;
      if (rec_fail[m]) begin
        rec_info |= {rec_i[m].row, rec_i[m].elem, rec_i[m].opi};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail1_q <= '0;
    end else begin
      fail1_q <= rec_fail;
    end
  end

  always_ff @(posedge clk_i) begin
    info1_q <= rec_info;
  end

  // prefix counts, log depth
  always_comb begin
    count_t [NM-1:0] level;
    for (int unsigned m = 0; m < NM; m++) begin
      inclusive[m] = count_t'(fail1_q[m]);
    end
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level = inclusive;
      for (int unsigned m = 0; m < NM; m++) begin
        if (m >= (1 << l)) begin
          inclusive[m] = level[m] + level[m-(1<<l)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail2_q  <= '0;
      count2_q <= '0;
    end else begin
      fail2_q  <= fail1_q;
      count2_q <= inclusive[NM-1];
    end
  end

  always_ff @(posedge clk_i) begin
    prefix2_q[0] <= '0;
    for (int unsigned m = 1; m < NM; m++) begin
      prefix2_q[m] <= inclusive[m-1];
    end
    info2_q <= info1_q;
  end

  // the hit needs only the low bits of the remainder, because a cycle holds at most NM fails
  assign hit = !found_q && remain_q[SKIP_W-1:CNT_W] == '0 && count2_q > remain_q[CNT_W-1:0];
  assign count_sum = {1'b0, run_fails_q} + (RUN_FAIL_CNT_W + 1)'(count2_q);
  assign stop_sum = {1'b0, run_fails_q} + (RUN_FAIL_CNT_W + 1)'(remain_q[CNT_W-1:0]) +
      (RUN_FAIL_CNT_W + 1)'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remain_q    <= '0;
      found_q     <= 1'b0;
      run_fails_q <= '0;
      stopped_q   <= 1'b0;
      any_fail_q  <= 1'b0;
      hit3_q      <= 1'b0;
    end else if (start_i) begin
      remain_q   <= stop_mode_i ? skip_i : '0;
      found_q    <= 1'b0;
      any_fail_q <= 1'b0;
      hit3_q     <= 1'b0;
      if (software_i) begin
        run_fails_q <= '0;
        stopped_q   <= 1'b0;
      end
    end else begin
      hit3_q <= hit;
      if (hit) begin
        found_q <= 1'b1;
      end else if (!found_q) begin
        remain_q <= remain_q - SKIP_W'(count2_q);
      end

      if (|fail1_q) begin
        any_fail_q <= 1'b1;
      end

      if (software_i && !(stop_mode_i && found_q)) begin
        if (stop_mode_i && hit) begin
          run_fails_q <= stop_sum[RUN_FAIL_CNT_W] ? '1 : stop_sum[RUN_FAIL_CNT_W-1:0];
          stopped_q   <= 1'b1;
        end else begin
          run_fails_q <= count_sum[RUN_FAIL_CNT_W] ? '1 : count_sum[RUN_FAIL_CNT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fail3_q   <= fail2_q;
    prefix3_q <= prefix2_q;
    remain3_q <= remain_q[CNT_W-1:0];
    info3_q   <= info2_q;
  end

  // the flag still holds the last run's stop while the new run starts
  assign halt_o = stopped_q && stop_mode_i && !start_i;

  // select the fail and time the collar load
  always_comb begin
    for (int unsigned m = 0; m < NM; m++) begin
      select[m] = hit3_q && software_i && fail3_q[m] && prefix3_q[m] == remain3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else begin
      load_q[0] <= select;
      for (int unsigned s = 1; s < LOAD_STAGES; s++) begin
        load_q[s] <= load_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    load_info_q[0] <= info3_q;
    for (int unsigned s = 1; s < LOAD_STAGES; s++) begin
      load_info_q[s] <= load_info_q[s-1];
    end
  end

  assign cap_load_o = load_q[LOAD_STAGES-1];

  always_comb begin
    load_macro = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (cap_load_o[m]) begin
        load_macro |= MACRO_IDX_W'(m);
      end
    end
  end

  // the collar shows the words from the cycle after its load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= |cap_load_o;
    end
  end

  always_ff @(posedge clk_i) begin
    pend_sel_q   <= cap_load_o;
    pend_macro_q <= load_macro;
    pend_info_q  <= load_info_q[LOAD_STAGES-1];
  end

  always_comb begin
    cap_word = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (pend_sel_q[m]) begin
        cap_word |= cap_i[m];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else if (start_i && software_i) begin
      capture_q <= '0;
    end else if (pend_q) begin
      capture_q.valid                                 <= 1'b1;
      capture_q.macro                                 <= pend_macro_q;
      {capture_q.addr, capture_q.elem, capture_q.opi} <= pend_info_q;
      capture_q.expected                              <= cap_word.expected;
      capture_q.read                                  <= cap_word.read;
    end
  end

  assign fail_o      = any_fail_q;
  assign stopped_o   = stopped_q;
  assign run_fails_o = run_fails_q;
  assign capture_o   = capture_q;

`ifndef SYNTHESIS
  logic lockstep_ok;

  always_comb begin
    lockstep_ok = 1'b1;
    for (int unsigned m = 1; m < NM; m++) begin
      for (int unsigned n = 0; n < m; n++) begin
        if (mask_i[m] && mask_i[n] && rec_i[m].valid && rec_i[n].valid &&
            {rec_i[m].row, rec_i[m].elem, rec_i[m].opi} != {rec_i[n].row, rec_i[n].elem, rec_i[n].opi}) begin
          lockstep_ok = 1'b0;
        end
      end
    end
  end

  a_lockstep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_i |-> lockstep_ok)
  else $error("records of one cycle belong to different ops");

  a_load_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cap_load_o))
  else $error("more than one capture load");

  a_hit_selects :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit3_q && software_i |-> $onehot(select))
  else $error("hit without exactly one selected fail");

  a_hit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit && !start_i |=> found_q)
  else $error("hit did not latch");

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count2_q <= count_t'(NM))
  else $error("fail count above the macro count");
`endif

endmodule
