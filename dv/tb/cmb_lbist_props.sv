module cmb_lbist_props
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type rom_req_t = cmb_lbist_rom_req_t,
    parameter type rom_rsp_t = cmb_lbist_rom_rsp_t,
    parameter int unsigned CNT_W = 40,
    parameter int unsigned ROM_LATENCY = 4,
    // assertions checked by a proof, one bit each in the order of the list below
    parameter logic [20:0] CHECK = '1,
    localparam int unsigned NSEG = CFG.num_seg,
    localparam int unsigned NC = CFG.num_chains
) (
    input logic clk_i,
    input logic rst_ni,

    input rom_req_t rom_req_o,
    input rom_rsp_t rom_rsp_i,

    input logic qsc_req_o,
    input logic qsc_ack_i,

    input logic [NSEG-1:0]         seg_test_o,
    input logic [NSEG-1:0]         seg_clk_en_o,
    input logic [NSEG-1:0]         seg_se_o,
    input logic [NSEG-1:0]         seg_xb_o,
    input logic [NSEG-1:0]         seg_iso_o,
    input logic [NSEG-1:0]         seg_rst_no,
    input logic [NSEG-1:0][NC-1:0] scan_out_i,
    input logic                    logic_ready_o,

    // register contents and commands as the register file shows them
    input cmb_lbist_regs_out_t  regs_out,
    input cmb_lbist_dump_head_t dump_head,
    input logic                 slice_busy,
    input logic                 run_busy,
    input logic [MAX_SIG_W-1:0] signature
);

  localparam int unsigned MISR_W = CFG.misr_w;
  localparam int unsigned DEPTH = CFG.fifo_depth;
  localparam int unsigned R = CFG.reset_cycles;
  localparam int unsigned QUEUE = 8;
  localparam int unsigned MODEL = 8;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  typedef logic [CNT_W-1:0] cnt_t;

  function automatic cnt_t seg_length(logic [SEG_IDX_W-1:0] seg);
    return cnt_t'(CFG.seg_len[seg]);
  endfunction

  function automatic cnt_t bump(cnt_t value);
    return value == CNT_MAX ? value : value + cnt_t'(1);
  endfunction

  function automatic logic [SEG_IDX_W-1:0] seg_index(logic [NSEG-1:0] bits);
    logic [SEG_IDX_W-1:0] seg;
    seg = '0;
    for (int unsigned s = 0; s < NSEG; s++) begin
      if (bits[s]) seg = SEG_IDX_W'(s);
    end
    return seg;
  endfunction

  // fixed cost of a test and its patterns, with the rom answering within four cycles
  function automatic cnt_t run_bound(cmb_lbist_ctl_word_t ctl, logic [SEG_IDX_W-1:0] seg);
    cnt_t shift;
    cnt_t pattern;
    shift = seg_length(seg) * cnt_t'(ctl.div);
    pattern = shift + cnt_t'(2) * cnt_t'(ctl.gap) + cnt_t'(ctl.loc) + cnt_t'(1);
    return cnt_t'(ctl.patterns) * pattern + shift + cnt_t'(2) * cnt_t'(ctl.gap) + cnt_t'(64);
  endfunction

  // an abort ends the run by the next strobe, or after the sixth response of a fetch
  function automatic cnt_t abort_bound(cmb_lbist_ctl_word_t ctl, logic known);
    cnt_t test;
    cnt_t fetch;
    test = cnt_t'(2) * cnt_t'(ctl.gap) + cnt_t'(ctl.loc) + cnt_t'(1) + cnt_t'(ctl.div) + cnt_t'(R) + cnt_t'(4);
    fetch = cnt_t'(ROM_LATENCY) + cnt_t'(8);
    return (known && test > fetch) ? test : fetch;
  endfunction

  function automatic logic [MISR_W-1:0] misr_step(logic [MISR_W-1:0] misr, logic [NC-1:0] slice);
    logic [2*MISR_W-1:0] wide;
    wide = (2 * MISR_W)'(slice);
    return {misr[MISR_W-2:0], 1'b0} ^ (misr[MISR_W-1] ? CFG.misr_poly[MISR_W-1:0] : '0) ^
        wide[MISR_W-1:0] ^ wide[2*MISR_W-1:MISR_W];
  endfunction

  // rom words in flight, answered in order
  logic [QUEUE-1:0][WORD_IDX_W-1:0] queue_word_q;
  logic [QUEUE-1:0][SEG_IDX_W-1:0] queue_seg_q;
  logic [QUEUE-1:0][3:0] queue_age_q;
  logic [3:0] queue_count_q;
  logic [WORD_IDX_W-1:0] rsp_word;
  logic [SEG_IDX_W-1:0] rsp_seg;
  logic rsp_slow;

  assign rsp_word = queue_word_q[0];
  assign rsp_seg = queue_seg_q[0];
  assign rsp_slow = rom_rsp_i.valid && 32'(queue_age_q[0]) > ROM_LATENCY;

  logic queue_pop;
  logic [3:0] queue_slot;

  assign queue_pop = rom_rsp_i.valid && queue_count_q != '0;
  assign queue_slot = queue_pop ? queue_count_q - 4'd1 : queue_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_word_q <= '0;
      queue_seg_q <= '0;
      queue_age_q <= '0;
      queue_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < QUEUE; i++) begin
        if (queue_pop && i + 1 < QUEUE) begin
          queue_word_q[i] <= queue_word_q[i+1];
          queue_seg_q[i] <= queue_seg_q[i+1];
          queue_age_q[i] <= queue_age_q[i+1] == 4'hF ? 4'hF : queue_age_q[i+1] + 4'd1;
        end else if (queue_age_q[i] != 4'hF) begin
          queue_age_q[i] <= queue_age_q[i] + 4'd1;
        end
      end
      if (rom_req_o.valid && 32'(queue_slot) < QUEUE) begin
        queue_word_q[queue_slot] <= rom_req_o.addr[WORD_IDX_W-1:0];
        queue_seg_q[queue_slot] <= rom_req_o.addr[ROM_ADDR_W-1-:SEG_IDX_W];
        queue_age_q[queue_slot] <= 4'd1;
      end
      queue_count_q <= queue_slot + ((rom_req_o.valid && 32'(queue_slot) < QUEUE) ? 4'd1 : 4'd0);
    end
  end

  // last entry words seen on the rom port
  cmb_lbist_ctl_word_t rom_ctl_q;
  logic [MAX_NC-1:0] rom_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rom_ctl_q <= '0;
      rom_mask_q <= '0;
    end else if (rom_rsp_i.valid) begin
      if (rsp_word == 3'd0) rom_ctl_q <= rom_rsp_i.data;
      if (rsp_word == 3'd2) rom_mask_q[31:0] <= rom_rsp_i.data;
      if (rsp_word == 3'd3) rom_mask_q[63:32] <= rom_rsp_i.data;
    end
  end

  // segment outputs
  logic iso_any;
  logic iso_any_q;
  logic iso_rise;
  logic strobe;
  logic capture;
  logic sw_window;
  logic held;
  logic held_q;
  logic req_q;
  logic ack_q;

  assign iso_any = seg_iso_o != '0;
  assign iso_rise = iso_any && !iso_any_q;
  assign strobe = (seg_clk_en_o & seg_se_o) != '0;
  assign capture = (seg_clk_en_o & ~seg_se_o) != '0;
  assign held = qsc_req_o && qsc_ack_i;
  assign sw_window = logic_ready_o && !slice_busy;

  // entry of the test under way, taken when isolation rises
  cmb_lbist_ctl_word_t test_ctl_q;
  logic [NC-1:0] test_mask_q;
  logic [SEG_IDX_W-1:0] test_seg_q;
  logic test_sw_q;
  logic test_aborted_q;
  cmb_lbist_ctl_word_t test_ctl;
  logic [NC-1:0] test_mask;
  logic [SEG_IDX_W-1:0] test_seg;
  logic test_sw;
  logic test_regs;

  assign test_regs = sw_window && regs_out.run_from_regs;

  always_comb begin
    test_ctl = test_ctl_q;
    test_mask = test_mask_q;
    test_seg = test_seg_q;
    test_sw = test_sw_q;
    if (iso_rise) begin
      test_ctl = test_regs ? regs_out.entry.ctl : rom_ctl_q;
      test_mask = test_regs ? regs_out.entry.mask[NC-1:0] : rom_mask_q[NC-1:0];
      test_seg = seg_index(seg_iso_o);
      test_sw = sw_window;
    end
  end

  // strobes and capture groups of the test
  cnt_t strobes_q;
  cnt_t pulses_q;
  cnt_t groups_q;
  logic capture_q;
  logic [NSEG-1:0] test_q;
  logic [NSEG-1:0] iso_q;
  logic [NSEG-1:0] after_q;
  logic [NSEG-1:0] dirty_q;
  logic ack_low_q;
  cnt_t length;
  cnt_t pulses;
  logic unload_strobe;
  logic dump_strobe;

  assign length = seg_length(test_seg);
  assign pulses = test_ctl.loc ? cnt_t'(2) : cnt_t'(1);
  assign unload_strobe = strobe && groups_q != '0;
  assign dump_strobe = strobe && test_sw && test_ctl.dump && groups_q == cnt_t'(test_ctl.patterns);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_any_q <= 1'b0;
      held_q <= 1'b0;
      req_q <= 1'b0;
      ack_q <= 1'b0;
      test_ctl_q <= '0;
      test_mask_q <= '0;
      test_seg_q <= '0;
      test_sw_q <= 1'b0;
      test_aborted_q <= 1'b0;
      strobes_q <= '0;
      pulses_q <= '0;
      groups_q <= '0;
      capture_q <= 1'b0;
      test_q <= '0;
      iso_q <= '0;
      after_q <= '0;
      dirty_q <= '0;
      ack_low_q <= 1'b0;
    end else begin
      iso_any_q <= iso_any;
      held_q <= held;
      req_q <= qsc_req_o;
      ack_q <= qsc_ack_i;
      test_ctl_q <= test_ctl;
      test_mask_q <= test_mask;
      test_seg_q <= test_seg;
      test_sw_q <= test_sw;
      if (iso_rise) test_aborted_q <= 1'b0;
      if (regs_out.abort && iso_any && test_sw) test_aborted_q <= 1'b1;

      if (iso_rise) begin
        strobes_q <= '0;
        pulses_q  <= '0;
        groups_q  <= '0;
      end else if (capture) begin
        strobes_q <= '0;
        pulses_q  <= bump(capture_q ? pulses_q : '0);
        if (!capture_q) groups_q <= bump(groups_q);
      end else if (strobe) begin
        strobes_q <= bump(strobes_q);
        pulses_q  <= '0;
      end
      capture_q <= capture;

      test_q <= seg_test_o;
      iso_q <= seg_iso_o;
      after_q <= (after_q | seg_test_o) & seg_iso_o;
      for (int unsigned s = 0; s < NSEG; s++) begin
        if (seg_clk_en_o[s]) dirty_q[s] <= 1'b1;
        else if (!seg_rst_no[s]) dirty_q[s] <= 1'b0;
      end

      if (qsc_req_o) ack_low_q <= 1'b0;
      else if (!qsc_ack_i) ack_low_q <= 1'b1;
    end
  end

  // reference signature
  logic [MISR_W-1:0] misr_q;
  logic [NC-1:0] slice_q;
  logic take_q;
  logic compare_q;
  logic compare;

  assign compare = iso_any && (compare_q || seg_se_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
      slice_q <= '0;
      take_q <= 1'b0;
      compare_q <= 1'b0;
    end else begin
      take_q <= unload_strobe;
      slice_q <= scan_out_i[test_seg] & ~test_mask;
      compare_q <= compare && !iso_rise;
      if (iso_rise) misr_q <= '0;
      else if (take_q) misr_q <= misr_step(misr_q, slice_q);
    end
  end

  // reference dump fifo, from the strobes of the last unload of a dump run
  logic [MODEL-1:0][LEN_W-1:0] model_index_q;
  logic [MODEL-1:0][NC-1:0] model_slice_q;
  logic [3:0] model_count_q;
  logic model_ok_q;
  logic stage_q;
  logic [LEN_W-1:0] stage_index_q;
  logic [NC-1:0] stage_slice_q;
  logic model_pop;
  logic model_push;
  logic [3:0] model_slot;

  assign model_pop = regs_out.dump_pop && model_count_q != '0;
  assign model_push = stage_q;
  assign model_slot = model_pop ? model_count_q - 4'd1 : model_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_index_q <= '0;
      model_slice_q <= '0;
      model_count_q <= '0;
      model_ok_q <= 1'b1;
      stage_q <= 1'b0;
      stage_index_q <= '0;
      stage_slice_q <= '0;
    end else begin
      stage_q <= dump_strobe;
      stage_index_q <= LEN_W'(strobes_q);
      stage_slice_q <= scan_out_i[test_seg] & ~test_mask;
      for (int unsigned i = 0; i < MODEL; i++) begin
        if (model_pop && i + 1 < MODEL) begin
          model_index_q[i] <= model_index_q[i+1];
          model_slice_q[i] <= model_slice_q[i+1];
        end
      end
      if (model_push && 32'(model_slot) < MODEL) begin
        model_index_q[model_slot] <= stage_index_q;
        model_slice_q[model_slot] <= stage_slice_q;
      end
      model_count_q <= model_slot + ((model_push && 32'(model_slot) < MODEL) ? 4'd1 : 4'd0);
      if (regs_out.start) begin
        model_count_q <= '0;
        model_ok_q <= 1'b1;
      end else if (regs_out.abort) begin
        model_ok_q <= 1'b0;
      end
    end
  end

  // window of the job scheduler and its entry
  cnt_t window_cnt_q;
  cnt_t window_cnt;
  logic window_entry_q;
  cmb_lbist_ctl_word_t window_ctl_q;
  logic [SEG_IDX_W-1:0] window_seg_q;
  logic window_slow_q;
  logic window_entry;
  cmb_lbist_ctl_word_t window_ctl;
  logic [SEG_IDX_W-1:0] window_seg;
  logic window_dump;
  cnt_t window_bound;

  assign window_cnt = held_q ? window_cnt_q : '0;

  always_comb begin
    window_entry = held_q && window_entry_q;
    window_ctl = window_ctl_q;
    window_seg = window_seg_q;
    if (!window_entry && sw_window && regs_out.run_from_regs && run_busy) begin
      window_entry = 1'b1;
      window_ctl = regs_out.entry.ctl;
      window_seg = regs_out.run_seg;
    end
  end

  assign window_dump = window_entry && sw_window && window_ctl.dump;
  assign window_bound = window_entry ? run_bound(window_ctl, window_seg) : cnt_t'(64);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cnt_q <= '0;
      window_entry_q <= 1'b0;
      window_ctl_q <= '0;
      window_seg_q <= '0;
      window_slow_q <= 1'b0;
    end else begin
      window_cnt_q <= bump(window_cnt);
      if (!held) begin
        window_entry_q <= 1'b0;
        window_slow_q  <= 1'b0;
      end else begin
        window_entry_q <= window_entry;
        window_ctl_q   <= window_ctl;
        window_seg_q   <= window_seg;
        if (rom_rsp_i.valid && rsp_word == 3'd0) begin
          window_entry_q <= 1'b1;
          window_ctl_q   <= rom_rsp_i.data;
          window_seg_q   <= rsp_seg;
        end
        if (rsp_slow) window_slow_q <= 1'b1;
      end
    end
  end

  // a software run after its abort
  logic abort_q;
  cnt_t abort_cnt_q;
  logic abort_slow_q;
  logic run_over;
  cnt_t abort_cnt;
  cnt_t abort_limit;

  assign run_over = !run_busy && !(held && !slice_busy);
  assign abort_cnt = regs_out.abort ? '0 : abort_cnt_q;
  assign abort_limit = abort_bound(window_ctl, window_entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      abort_cnt_q <= '0;
      abort_slow_q <= 1'b0;
    end else begin
      abort_cnt_q <= bump(abort_cnt);
      if (regs_out.abort) begin
        abort_q <= !run_over;
        abort_slow_q <= rsp_slow;
      end else if (run_over) begin
        abort_q <= 1'b0;
      end else if (rsp_slow) begin
        abort_slow_q <= 1'b1;
      end
    end
  end

  // post, bounded by the sum of the bounds of the entries it fetches
  cnt_t post_cnt_q;
  cnt_t post_budget_q;
  logic post_entry_q;
  logic post_slow_q;
  cnt_t post_budget;

  assign post_budget = post_entry_q ? post_budget_q : cnt_t'(64);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_cnt_q <= '0;
      post_budget_q <= '0;
      post_entry_q <= 1'b0;
      post_slow_q <= 1'b0;
    end else if (!logic_ready_o) begin
      post_cnt_q <= bump(post_cnt_q);
      if (rom_rsp_i.valid && rsp_word == 3'd0) begin
        post_budget_q <= post_budget_q + run_bound(rom_rsp_i.data, rsp_seg);
        post_entry_q <= 1'b1;
      end
      if (rsp_slow) post_slow_q <= 1'b1;
    end
  end

  // properties, one expression each
  logic one_segment;
  logic outputs_in_test;
  logic xb_is_iso;
  logic functional_rest;
  logic test_isolated;
  logic reset_isolated;
  logic release_clean;
  logic window_in_time;
  logic abort_in_time;
  logic returned;
  logic post_in_time;
  logic strobes_per_capture;
  logic strobes_at_end;
  logic pulses_per_capture;
  logic captures_per_test;
  logic misr_matches;
  logic fifo_fits;
  logic fifo_matches;
  logic held_for_test;
  logic raise_after_low;
  logic kept_until_ack;

  assign one_segment = (seg_iso_o & (seg_iso_o - 1'b1)) == '0 && (seg_test_o & (seg_test_o - 1'b1)) == '0;
  assign outputs_in_test = ((seg_clk_en_o | seg_se_o) & ~seg_test_o) == '0;
  assign xb_is_iso = seg_xb_o == seg_iso_o;
  assign functional_rest = !logic_ready_o || (~seg_rst_no & ~seg_iso_o) == '0;

  assign test_isolated = (seg_test_o & ~seg_iso_o) == '0;
  assign reset_isolated = (~seg_rst_no & (seg_test_o | after_q) & ~seg_iso_o) == '0;
  assign release_clean = (iso_q & ~seg_iso_o & dirty_q) == '0;

  assign window_in_time = !held || window_slow_q || rsp_slow || window_dump ||
      window_cnt < window_bound;
  assign abort_in_time = !(abort_q || regs_out.abort) || run_over || abort_slow_q || rsp_slow ||
      abort_cnt <= abort_limit;
  assign returned = !(req_q && !qsc_req_o) || !iso_any;
  assign post_in_time = logic_ready_o || post_slow_q || rsp_slow || post_cnt_q <= post_budget + cnt_t'(1);

  assign strobes_per_capture = !capture || capture_q || strobes_q == length;
  assign strobes_at_end = !((test_q != '0) && seg_test_o == '0) || test_aborted_q ||
      (strobes_q == length && groups_q == cnt_t'(test_ctl.patterns));
  assign pulses_per_capture = (!strobe || !capture_q || pulses_q == pulses) &&
      (!capture || !capture_q || pulses_q < pulses);
  assign captures_per_test = !capture || capture_q || groups_q < cnt_t'(test_ctl.patterns);

  assign misr_matches = !compare || signature[MISR_W-1:0] == misr_q;

  assign fifo_fits = !model_ok_q || model_count_q <= 4'(DEPTH);
  assign fifo_matches = !model_ok_q || (dump_head.valid == (model_count_q != '0) &&
      (!dump_head.valid || (dump_head.index == model_index_q[0] &&
      dump_head.slice[NC-1:0] == model_slice_q[0])));

  assign held_for_test = !logic_ready_o || held ||
      (seg_iso_o | seg_test_o | seg_xb_o | seg_clk_en_o | seg_se_o | ~seg_rst_no) == '0;
  assign raise_after_low = !(qsc_req_o && !req_q) || ack_low_q;
  assign kept_until_ack = !(req_q && !ack_q) || qsc_req_o;

`ifdef FORMAL
  // the proof harness assumes its environment and checks each property as one expression
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (CHECK[0]) p1_one_segment : assert (one_segment);
      if (CHECK[1]) p1_outputs_in_test : assert (outputs_in_test);
      if (CHECK[2]) p1_xb_is_iso : assert (xb_is_iso);
      if (CHECK[3]) p1_functional_rest : assert (functional_rest);
      if (CHECK[4]) p2_test_isolated : assert (test_isolated);
      if (CHECK[5]) p2_reset_isolated : assert (reset_isolated);
      if (CHECK[6]) p2_release_clean : assert (release_clean);
      if (CHECK[7]) p3_window_in_time : assert (window_in_time);
      if (CHECK[8]) p3_abort_in_time : assert (abort_in_time);
      if (CHECK[9]) p3_returned : assert (returned);
      if (CHECK[10]) p4_strobes_per_capture : assert (strobes_per_capture);
      if (CHECK[11]) p4_strobes_at_end : assert (strobes_at_end);
      if (CHECK[12]) p4_pulses_per_capture : assert (pulses_per_capture);
      if (CHECK[13]) p4_captures_per_test : assert (captures_per_test);
      if (CHECK[14]) p5_misr_matches : assert (misr_matches);
      if (CHECK[15]) p6_held_for_test : assert (held_for_test);
      if (CHECK[16]) p6_raise_after_low : assert (raise_after_low);
      if (CHECK[17]) p6_kept_until_ack : assert (kept_until_ack);
      if (CHECK[18]) p7_fifo_fits : assert (fifo_fits);
      if (CHECK[19]) p7_fifo_matches : assert (fifo_matches);
      if (CHECK[20]) p3_post_in_time : assert (post_in_time);
    end
  end
`else
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  // one segment under test
  p1_one_segment :
  assert property ($onehot0(seg_iso_o) && $onehot0(seg_test_o))
  else $error("more than one segment under test");

  p1_outputs_in_test :
  assert property (((seg_clk_en_o | seg_se_o) & ~seg_test_o) == '0)
  else $error("clock enable or scan enable outside the segment in test mode");

  p1_xb_is_iso :
  assert property (seg_xb_o == seg_iso_o)
  else $error("x-bounding and isolation differ");

  p1_functional_rest :
  assert property (logic_ready_o |-> (~seg_rst_no & ~seg_iso_o) == '0)
  else $error("segment held in reset outside a test after POST");

  // isolation
  p2_test_isolated :
  assert property ((seg_test_o & ~seg_iso_o) == '0)
  else $error("segment in test mode without isolation");

  p2_reset_isolated :
  assert property ((~seg_rst_no & (seg_test_o | after_q) & ~seg_iso_o) == '0)
  else $error("segment in its reset after a test without isolation");

  p2_release_clean :
  assert property ((iso_q & ~seg_iso_o & dirty_q) == '0)
  else $error("segment left isolation with no reset after its last test clock");

  // runs end in time
  p3_window_in_time :
  assert property (held && !window_slow_q && !rsp_slow && !window_dump |->
                   window_cnt < window_bound)
  else $error("window held for %0d cycles, bound %0d", window_cnt, window_bound);

  p3_abort_in_time :
  assert property ((abort_q || regs_out.abort) && !run_over && !abort_slow_q && !rsp_slow |->
                   abort_cnt <= abort_limit)
  else $error("run still busy %0d cycles after its abort, bound %0d", abort_cnt, abort_limit);

  p3_returned :
  assert property ($fell(qsc_req_o) |-> !iso_any)
  else $error("window returned with a segment isolated");

  p3_post_in_time :
  assert property (!logic_ready_o && !post_slow_q && !rsp_slow |-> post_cnt_q <= post_budget + cnt_t'(1))
  else $error("POST still running after %0d cycles, bound %0d", post_cnt_q, post_budget + cnt_t'(1));

  // pattern shape
  p4_strobes_per_capture :
  assert property (capture && !capture_q |-> strobes_q == length)
  else $error("%0d strobes before a capture, expected %0d", strobes_q, length);

  p4_strobes_at_end :
  assert property ($fell(seg_test_o != '0) && !test_aborted_q |->
                   strobes_q == length && groups_q == cnt_t'(test_ctl.patterns))
  else $error("test ended after %0d captures and %0d strobes", groups_q, strobes_q);

  p4_pulses_per_capture :
  assert property ((strobe && capture_q |-> pulses_q == pulses) and
                   (capture && capture_q |-> pulses_q < pulses))
  else $error("capture of %0d pulses, expected %0d", pulses_q, pulses);

  p4_captures_per_test :
  assert property (capture && !capture_q |-> groups_q < cnt_t'(test_ctl.patterns))
  else $error("more than P captures in a test");

  // compaction
  p5_misr_matches :
  assert property (compare |-> signature[MISR_W-1:0] == misr_q)
  else $error("misr differs from the unmasked unload strobes");

  // quiesce handshake
  p6_held_for_test :
  assert property (logic_ready_o && (seg_iso_o | seg_test_o | seg_xb_o | seg_clk_en_o |
                   seg_se_o | ~seg_rst_no) != '0 |-> held)
  else $error("segment out of functional mode without the acknowledge");

  p6_raise_after_low :
  assert property (qsc_req_o && !req_q |-> ack_low_q)
  else $error("request raised before the acknowledge was seen low");

  p6_kept_until_ack :
  assert property (req_q && !ack_q |-> qsc_req_o)
  else $error("request withdrawn before its acknowledge");

  // dump fifo
  p7_fifo_fits :
  assert property (model_ok_q |-> model_count_q <= 4'(DEPTH))
  else $error("dump fifo holds more than its depth");

  p7_fifo_matches :
  assert property (model_ok_q |-> dump_head.valid == (model_count_q != '0) &&
                   (!dump_head.valid || (dump_head.index == model_index_q[0] &&
                   dump_head.slice[NC-1:0] == model_slice_q[0])))
  else $error("dump fifo head differs from the dump unload");
`endif

endmodule

`ifndef FORMAL
bind cmb_lbist_top cmb_lbist_props #(
    .CFG(CFG)
) u_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rom_req_o    (rom_req_o),
    .rom_rsp_i    (rom_rsp_i),
    .qsc_req_o    (qsc_req_o),
    .qsc_ack_i    (qsc_ack_i),
    .seg_test_o   (seg_test_o),
    .seg_clk_en_o (seg_clk_en_o),
    .seg_se_o     (seg_se_o),
    .seg_xb_o     (seg_xb_o),
    .seg_iso_o    (seg_iso_o),
    .seg_rst_no   (seg_rst_no),
    .scan_out_i   (scan_out_i),
    .logic_ready_o(logic_ready_o),
    .regs_out     (regs_out),
    .dump_head    (dump_head),
    .slice_busy   (slice_busy),
    .run_busy     (u_regs.run_status_q.busy),
    .signature    (signature)
);
`endif
