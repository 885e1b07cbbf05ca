module cmb_lbist_ctrl
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type run_req_t = cmb_lbist_run_req_t,
    parameter type result_t = cmb_lbist_result_t,
    parameter type entry_t = cmb_lbist_entry_t,
    parameter type seq_cmd_t = cmb_lbist_seq_cmd_t,
    parameter type rom_req_t = cmb_lbist_rom_req_t,
    parameter type rom_rsp_t = cmb_lbist_rom_rsp_t,
    localparam int unsigned NSEG = CFG.num_seg
) (
    input logic clk_i,
    input logic rst_ni,

    // scheduler
    input  run_req_t                 run_req_i,
    input  logic                     abort_i,
    input  logic                     hold_release_i,
    output logic                     busy_o,
    output result_t                  result_o,
    output logic                     result_last_o,
    output logic                     run_end_o,
    output logic                     test_busy_o,
    output logic     [SEG_IDX_W-1:0] test_seg_o,
    output logic                     dump_busy_o,

    // entry registers
    input entry_t entry_regs_i,

    // test-data rom
    output rom_req_t rom_req_o,
    input  rom_rsp_t rom_rsp_i,

    // pattern sequencer
    output seq_cmd_t seq_cmd_o,
    output logic     seq_abort_o,
    input  logic     seq_end_i,
    input  logic     seq_aborted_i,

    // misr
    input logic                 sig_valid_i,
    input logic [MAX_SIG_W-1:0] signature_i,
    input logic                 sig_match_i,

    // dump fifo
    input  logic dump_empty_i,
    output logic dump_flush_o,

    // segments
    output logic [NSEG-1:0] seg_test_o,
    output logic [NSEG-1:0] seg_xb_o,
    output logic [NSEG-1:0] seg_iso_o,
    output logic [NSEG-1:0] seg_rst_no
);

  localparam int unsigned NUM_ENTRIES = CFG.entries;
  localparam int unsigned RESET_CYCLES = CFG.reset_cycles;
  localparam int unsigned CNT_W = RESET_CNT_W + 1;
  localparam logic [CNT_W-1:0] CNT_RST_END = CNT_W'(RESET_CYCLES);
  localparam logic [CNT_W-1:0] CNT_ISO_END = CNT_W'(RESET_CYCLES + 2);

  typedef enum logic [2:0] {
    CTRL_IDLE,
    CTRL_FETCH,
    CTRL_ISO,
    CTRL_RUN,
    CTRL_RST,
    CTRL_DRAIN
  } ctrl_state_e;

  ctrl_state_e state_q;
  logic [CNT_W-1:0] cnt_q;

  // run
  cmb_lbist_origin_e origin_q;
  logic from_regs_q;
  logic held_q;
  logic abort_q;
  logic aborted_q;

  // test under way
  logic [SEG_IDX_W-1:0] cur_seg_q;
  logic [ENTRY_IDX_W-1:0] cur_entry_q;
  logic cur_last_q;
  logic cur_dump_q;
  logic [MAX_SIG_W-1:0] sig_q;
  logic match_q;

  // entry fetch
  logic fetch_q;
  logic [SEG_IDX_W-1:0] fetch_seg_q;
  logic [ENTRY_IDX_W-1:0] fetch_entry_q;
  logic [WORD_IDX_W-1:0] rsp_word_q;
  logic fetch_err_q;
  logic buf_valid_q;
  entry_t buf_q;
  rom_req_t rom_req_q;

  // next entry of the post walk
  logic walk_fetch_q;
  logic next_valid_q;
  logic [SEG_IDX_W-1:0] next_seg_q;
  logic [ENTRY_IDX_W-1:0] next_entry_q;

  // results and segment flops
  result_t result_q;
  logic result_last_q;
  logic run_end_q;
  logic flush_q;
  logic [NSEG-1:0] hold_q;
  logic [NSEG-1:0] test_q;
  logic [NSEG-1:0] iso_q;
  logic [NSEG-1:0] rst_nq;

  logic abort_act;
  logic abort_now;
  logic rsp_last;
  logic entry_ready;
  logic entry_err;
  logic entry_ok;
  logic entry_last;
  logic fetch_start;
  logic [SEG_IDX_W-1:0] fetch_seg;
  logic [ENTRY_IDX_W-1:0] fetch_entry;
  logic fetch_from_regs;
  logic cmd_issue;
  logic test_end;
  logic decide;
  logic iso_end;
  logic run_done;
  logic dump_abort;
  logic dump_flush;
  logic dump_cut_q;
  logic test_done;
  logic drain_done;
  cmb_lbist_outcome_e test_outcome;
  logic walk_next_valid;
  logic [SEG_IDX_W-1:0] walk_next_seg;
  logic [ENTRY_IDX_W-1:0] walk_next_entry;
  logic [NSEG-1:0] hold_d;
  logic [NSEG-1:0] test_rst_d;

  function automatic logic [NSEG-1:0] seg_bit(logic [SEG_IDX_W-1:0] seg);
    logic [NSEG-1:0] bits;
    for (int unsigned s = 0; s < NSEG; s++) begin
      bits[s] = (32'(seg) == s);
    end
    return bits;
  endfunction

  function automatic logic is_last_entry(logic [ENTRY_IDX_W-1:0] entry, logic last);
    return last || (32'(entry) + 1 >= NUM_ENTRIES);
  endfunction

  // software aborts only
  assign abort_act = abort_i && (state_q != CTRL_IDLE) && (origin_q == ORIGIN_SW);
  assign abort_now = abort_act || abort_q;

  // the entry is complete in the cycle its sixth response arrives
  assign rsp_last = fetch_q && rom_rsp_i.valid && (rsp_word_q == WORD_IDX_W'(ENTRY_USED_WORDS - 1));
  assign entry_ready = buf_valid_q || rsp_last;
  assign entry_err = fetch_err_q || (rsp_last && rom_rsp_i.err);
  assign entry_ok = !entry_err && entry_legal(buf_q);
  assign entry_last = is_last_entry(fetch_entry_q, buf_q.ctl.last);

  // next entry of the post walk, after the current one or after a not-run
  always_comb begin
    walk_next_valid = 1'b0;
    walk_next_seg   = fetch_seg_q;
    walk_next_entry = '0;
    if (entry_ok && !entry_last) begin
      walk_next_valid = 1'b1;
      walk_next_entry = fetch_entry_q + 1'b1;
    end else if (32'(fetch_seg_q) + 1 < NSEG) begin
      walk_next_valid = 1'b1;
      walk_next_seg   = fetch_seg_q + 1'b1;
    end
  end

  assign cmd_issue = (state_q == CTRL_ISO) && (cnt_q == CNT_W'(4)) && !abort_act;
  assign test_end = ((state_q == CTRL_RUN) && seq_end_i) || ((state_q == CTRL_ISO) && abort_act);
  assign iso_end = (state_q == CTRL_RST) && (cnt_q == CNT_ISO_END);
  assign decide = (state_q == CTRL_FETCH) && entry_ready;

  // an abort after the last strobe only flushes a dump run and ends it with its compare
  assign dump_abort = abort_act && cur_dump_q && (state_q == CTRL_RST || state_q == CTRL_DRAIN);

  always_comb begin
    run_done = 1'b0;
    if (decide) begin
      run_done = abort_now || (!entry_ok && !(origin_q == ORIGIN_POST && walk_next_valid));
    end else if (iso_end) begin
      run_done = !(origin_q == ORIGIN_POST && next_valid_q) &&
          (!cur_dump_q || dump_cut_q || dump_abort || dump_empty_i);
    end else if (state_q == CTRL_DRAIN) begin
      run_done = dump_abort || dump_empty_i;
    end
  end

  // the flush at e or later also takes the slice of the stopping strobe
  assign dump_flush = cur_dump_q && (dump_abort || (test_end && abort_now));

  assign test_done  = iso_end && (run_done || origin_q == ORIGIN_POST);

  // a dump run is decided in the first cycle its fifo is seen empty after the release
  assign drain_done = (state_q == CTRL_DRAIN) && run_done;

  // fetch launch; after a not-run of post the next fetch waits a cycle to keep the rom
  // response path out of the request and buffer enables
  always_comb begin
    fetch_start     = 1'b0;
    fetch_seg       = run_req_i.seg;
    fetch_entry     = run_req_i.entry;
    fetch_from_regs = run_req_i.from_regs;
    if (state_q == CTRL_IDLE && run_req_i.valid) begin
      fetch_start = 1'b1;
    end else if (walk_fetch_q || (cmd_issue && origin_q == ORIGIN_POST && next_valid_q)) begin
      fetch_start     = 1'b1;
      fetch_seg       = next_seg_q;
      fetch_entry     = next_entry_q;
      fetch_from_regs = 1'b0;
    end
  end

  // rom requests and responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rom_req_q     <= '0;
      fetch_q       <= 1'b0;
      fetch_seg_q   <= '0;
      fetch_entry_q <= '0;
      rsp_word_q    <= '0;
      fetch_err_q   <= 1'b0;
      buf_valid_q   <= 1'b0;
      buf_q         <= '0;
    end else begin
      if (rom_req_q.valid) begin
        if (rom_req_q.addr[WORD_IDX_W-1:0] == WORD_IDX_W'(ENTRY_USED_WORDS - 1)) begin
          rom_req_q.valid <= 1'b0;
        end else begin
          rom_req_q.addr[WORD_IDX_W-1:0] <= rom_req_q.addr[WORD_IDX_W-1:0] + 1'b1;
        end
      end

      if (fetch_q && rom_rsp_i.valid) begin
        unique case (rsp_word_q)
          3'd0: buf_q.ctl <= rom_rsp_i.data;
          3'd1: buf_q.seed <= rom_rsp_i.data;
          3'd2: buf_q.mask[31:0] <= rom_rsp_i.data;
          3'd3: buf_q.mask[63:32] <= rom_rsp_i.data;
          3'd4: buf_q.signature[31:0] <= rom_rsp_i.data;
          default: buf_q.signature[63:32] <= rom_rsp_i.data;
        endcase
        rsp_word_q  <= rsp_word_q + 1'b1;
        fetch_err_q <= fetch_err_q || rom_rsp_i.err;
        if (rsp_last) begin
          fetch_q     <= 1'b0;
          buf_valid_q <= 1'b1;
        end
      end

      if (decide) begin
        buf_valid_q <= 1'b0;
      end

      if (fetch_start) begin
        fetch_seg_q   <= fetch_seg;
        fetch_entry_q <= fetch_entry;
        rsp_word_q    <= '0;
        fetch_err_q   <= 1'b0;
        if (fetch_from_regs) begin
          buf_q       <= entry_regs_i;
          buf_valid_q <= 1'b1;
        end else begin
          fetch_q         <= 1'b1;
          buf_valid_q     <= 1'b0;
          rom_req_q.valid <= 1'b1;
          rom_req_q.addr  <= {fetch_seg, fetch_entry, WORD_IDX_W'(0)};
        end
      end
    end
  end

  // run sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CTRL_IDLE;
      cnt_q        <= '0;
      origin_q     <= ORIGIN_POST;
      from_regs_q  <= 1'b0;
      held_q       <= 1'b0;
      abort_q      <= 1'b0;
      aborted_q    <= 1'b0;
      dump_cut_q   <= 1'b0;
      cur_seg_q    <= '0;
      cur_entry_q  <= '0;
      cur_last_q   <= 1'b0;
      cur_dump_q   <= 1'b0;
      sig_q        <= '0;
      match_q      <= 1'b0;
      next_valid_q <= 1'b0;
      next_seg_q   <= '0;
      next_entry_q <= '0;
      walk_fetch_q <= 1'b0;
    end else begin
      walk_fetch_q <= 1'b0;
      unique case (state_q)
        CTRL_IDLE: begin
          if (run_req_i.valid) begin
            state_q     <= CTRL_FETCH;
            origin_q    <= run_req_i.origin;
            from_regs_q <= run_req_i.from_regs;
            held_q      <= run_req_i.held_in_reset;
            abort_q     <= run_req_i.origin == ORIGIN_SW && abort_i;
          end
        end

        CTRL_FETCH: begin
          if (decide) begin
            if (abort_now) begin
              state_q <= CTRL_IDLE;
              abort_q <= 1'b0;
            end else if (entry_ok) begin
              state_q      <= CTRL_ISO;
              cnt_q        <= '0;
              cur_seg_q    <= fetch_seg_q;
              cur_entry_q  <= fetch_entry_q;
              cur_last_q   <= entry_last;
              cur_dump_q   <= buf_q.ctl.dump && origin_q == ORIGIN_SW;
              aborted_q    <= 1'b0;
              dump_cut_q   <= 1'b0;
              sig_q        <= '0;
              match_q      <= 1'b0;
              next_valid_q <= walk_next_valid;
              next_seg_q   <= walk_next_seg;
              next_entry_q <= walk_next_entry;
            end else if (run_done) begin
              state_q <= CTRL_IDLE;
            end else begin
              walk_fetch_q <= 1'b1;
              next_seg_q   <= walk_next_seg;
              next_entry_q <= walk_next_entry;
            end
          end else if (abort_act) begin
            abort_q <= 1'b1;
          end
        end

        // an abort while isolating takes the place of the end of the patterns
        CTRL_ISO: begin
          if (abort_act) begin
            state_q   <= CTRL_RST;
            cnt_q     <= CNT_W'(1);
            aborted_q <= 1'b1;
          end else if (cmd_issue) begin
            state_q <= CTRL_RUN;
          end else begin
            cnt_q <= cnt_q + 1'b1;
          end
        end

        CTRL_RUN: begin
          if (seq_end_i) begin
            state_q   <= CTRL_RST;
            cnt_q     <= CNT_W'(1);
            aborted_q <= seq_aborted_i;
            abort_q   <= 1'b0;
          end else if (abort_act) begin
            abort_q <= 1'b1;
          end
        end

        CTRL_RST: begin
          if (iso_end) begin
            if (run_done) begin
              state_q <= CTRL_IDLE;
            end else if (origin_q == ORIGIN_POST && next_valid_q) begin
              state_q <= CTRL_FETCH;
            end else begin
              state_q <= CTRL_DRAIN;
            end
          end else begin
            cnt_q <= cnt_q + 1'b1;
          end
        end

        CTRL_DRAIN: begin
          if (run_done) begin
            state_q <= CTRL_IDLE;
          end
        end

        default: state_q <= CTRL_IDLE;
      endcase

      if (dump_flush) begin
        dump_cut_q <= 1'b1;
      end

      if ((state_q == CTRL_RUN || state_q == CTRL_RST) && sig_valid_i) begin
        sig_q   <= signature_i;
        match_q <= sig_match_i;
      end
    end
  end

  // results, one per test or not-run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q      <= '0;
      result_last_q <= 1'b0;
      run_end_q     <= 1'b0;
      flush_q       <= 1'b0;
    end else begin
      result_q.valid <= (decide && (abort_now || !entry_ok)) || test_done;
      run_end_q      <= (decide || iso_end) && run_done;
      flush_q        <= 1'b0;

      // fields follow the state, so the rom response only reaches the valid bits
      if (state_q == CTRL_FETCH) begin
        result_q.origin    <= origin_q;
        result_q.outcome   <= abort_now ? OUT_ABORTED : OUT_NOT_RUN;
        result_q.seg       <= fetch_seg_q;
        result_q.entry     <= fetch_entry_q;
        result_q.from_regs <= from_regs_q;
        result_q.isolated  <= 1'b0;
        result_q.signature <= '0;
        result_last_q      <= entry_last;
      end else if (iso_end) begin
        result_q.origin    <= origin_q;
        result_q.outcome   <= test_outcome;
        result_q.seg       <= cur_seg_q;
        result_q.entry     <= cur_entry_q;
        result_q.from_regs <= from_regs_q;
        result_q.isolated  <= 1'b1;
        result_q.signature <= sig_q;
        result_last_q      <= cur_last_q;
      end

      // slices left in the fifo by an aborted dump run
      if (dump_flush) begin
        flush_q <= 1'b1;
      end
    end
  end

  // post hold, released at i+2 of the segment's first test or when post ends
  always_comb begin
    hold_d = hold_q;
    if (hold_release_i || (run_end_q && origin_q == ORIGIN_POST)) begin
      hold_d = '0;
    end else if (held_q && state_q == CTRL_ISO && cnt_q == CNT_W'(1)) begin
      hold_d = hold_q & ~seg_bit(cur_seg_q);
    end
  end

  // reset of the tested segment from e+1 for R cycles
  always_comb begin
    test_rst_d = '0;
    if (test_end || (state_q == CTRL_RST && cnt_q < CNT_RST_END)) begin
      test_rst_d = seg_bit(cur_seg_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '1;
      test_q <= '0;
      iso_q  <= '0;
      rst_nq <= '0;
    end else begin
      hold_q <= hold_d;
      rst_nq <= ~(hold_d | test_rst_d);

      if (decide && !abort_now && entry_ok) begin
        iso_q <= seg_bit(fetch_seg_q);
      end else if (state_q == CTRL_RST && cnt_q == CNT_ISO_END) begin
        iso_q <= '0;
      end

      if (state_q == CTRL_ISO && cnt_q == '0 && !abort_act) begin
        test_q <= seg_bit(cur_seg_q);
      end else if (state_q == CTRL_RST && cnt_q == CNT_W'(1)) begin
        test_q <= '0;
      end
    end
  end

  // test command, taken by the sequencer and the misr at i+4
  always_comb begin
    seq_cmd_o           = '0;
    seq_cmd_o.valid     = cmd_issue;
    seq_cmd_o.seg       = cur_seg_q;
    seq_cmd_o.len       = CFG.seg_len[cur_seg_q];
    seq_cmd_o.div       = buf_q.ctl.div;
    seq_cmd_o.gap       = buf_q.ctl.gap;
    seq_cmd_o.loc       = buf_q.ctl.loc;
    seq_cmd_o.patterns  = buf_q.ctl.patterns;
    seq_cmd_o.dump      = cur_dump_q;
    seq_cmd_o.seed      = buf_q.seed;
    seq_cmd_o.mask      = buf_q.mask;
    seq_cmd_o.signature = buf_q.signature;
  end

  assign seq_abort_o  = (state_q == CTRL_RUN) && abort_now;
  assign rom_req_o    = rom_req_q;
  assign busy_o       = (state_q != CTRL_IDLE);
  assign test_outcome = aborted_q ? OUT_ABORTED : (match_q ? OUT_PASS : OUT_FAIL);

  always_comb begin
    result_o      = result_q;
    result_last_o = result_last_q;
    run_end_o     = run_end_q;
    if (drain_done) begin
      result_o.valid     = 1'b1;
      result_o.origin    = origin_q;
      result_o.outcome   = test_outcome;
      result_o.seg       = cur_seg_q;
      result_o.entry     = cur_entry_q;
      result_o.from_regs = from_regs_q;
      result_o.isolated  = 1'b1;
      result_o.signature = sig_q;
      result_last_o      = cur_last_q;
      run_end_o          = 1'b1;
    end
  end
  assign test_busy_o  = (iso_q != '0);
  assign test_seg_o   = cur_seg_q;
  assign dump_busy_o  = cur_dump_q && (state_q inside {CTRL_ISO, CTRL_RUN, CTRL_RST, CTRL_DRAIN});
  assign dump_flush_o = flush_q;
  assign seg_test_o   = test_q;
  assign seg_xb_o     = iso_q;
  assign seg_iso_o    = iso_q;
  assign seg_rst_no   = rst_nq;

`ifndef SYNTHESIS
  // test clocks seen since the segment's last reset
  logic [NSEG-1:0] dirty_q;
  logic [63:0] run_cycles_q;
  logic [63:0] run_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q      <= '0;
      run_cycles_q <= '0;
      run_bound_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < NSEG; s++) begin
        if (seg_test_o[s]) begin
          dirty_q[s] <= 1'b1;
        end else if (!seg_rst_no[s]) begin
          dirty_q[s] <= 1'b0;
        end
      end
      if (seq_cmd_o.valid) begin
        run_cycles_q <= '0;
        run_bound_q <= 64'(seq_cmd_o.gap) + 64'(seq_cmd_o.len) * 64'(seq_cmd_o.div) +
            64'(seq_cmd_o.patterns) * (64'(seq_cmd_o.len) * 64'(seq_cmd_o.div) +
            2 * 64'(seq_cmd_o.gap) + 64'(seq_cmd_o.loc) + 1) + 2;
      end else if (state_q == CTRL_RUN) begin
        run_cycles_q <= run_cycles_q + 1;
      end
    end
  end

  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_one_in_test :
  assert property ($onehot0(seg_test_o) && $onehot0(seg_iso_o));

  a_test_isolated :
  assert property ((seg_test_o & ~seg_iso_o) == '0);

  a_compared_isolated :
  assert property (result_o.valid && result_o.outcome inside {OUT_PASS, OUT_FAIL}
                   |-> result_o.isolated);

  a_reset_isolated :
  assert property ((~seg_rst_no & ~hold_q & ~seg_iso_o) == '0);

  a_release_after_reset :
  assert property ((dirty_q & ~iso_q & $past(iso_q)) == '0);

  a_test_in_window :
  assert property (state_q == CTRL_RUN || state_q == CTRL_RST |-> iso_q == seg_bit(cur_seg_q));

  a_pattern_bound :
  assert property (state_q == CTRL_RUN && !cur_dump_q |-> run_cycles_q <= run_bound_q);

  a_iso_sequence :
  assert property (cmd_issue |-> $past(
      seg_test_o, 3
  ) == seg_bit(
      cur_seg_q
  ) && iso_q == seg_bit(
      cur_seg_q
  ));

  a_one_result :
  assert property (run_end_o |-> result_o.valid);

  a_rom_sequence :
  assert property (rom_req_o.valid && rom_req_o.addr[WORD_IDX_W-1:0] != WORD_IDX_W'(ENTRY_USED_WORDS - 1)
                   |=> rom_req_o.valid);

  a_no_request_busy :
  assert property (run_req_i.valid |-> state_q == CTRL_IDLE);
`endif

endmodule
