module cmb_lbist_regs
  import cmb_lbist_pkg::*;
#(
    parameter cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT,
    parameter type bus_req_t = cmb_pkg::cmb_bus_req_t,
    parameter type bus_rsp_t = cmb_pkg::cmb_bus_rsp_t,
    parameter type regs_in_t = cmb_lbist_regs_in_t,
    parameter type regs_out_t = cmb_lbist_regs_out_t,
    localparam int unsigned STATUS_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // apb4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // bridge
    input  bus_req_t tap_req_i,
    output logic     tap_ack_o,
    output bus_rsp_t tap_rsp_o,

    // units
    input  regs_in_t          hw_i,
    input  cmb_lbist_result_t ctrl_result_i,
    input  logic              ctrl_result_last_i,
    output regs_out_t         sw_o,

    // outputs of the block
    output logic lbist_err_o,
    output logic eng_fence_o,
    output logic irq_o,

    // tap status snapshot
    output logic [STATUS_W-1:0] status_word_o
);

  localparam int unsigned NSEG = CFG.num_seg;
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned NUM_EVENTS = 8;
  localparam logic [31:0] ID_VALUE = 32'h434D_4C01;
  localparam logic [15:0] QSC_TIMEOUT_RESET = 16'd1024;
  localparam logic [MAX_SEG-1:0] SEG_BITS = MAX_SEG'((1 << NSEG) - 1);
  localparam logic [MAX_SIG_W-1:0] SIG_BITS = (CFG.misr_w >= MAX_SIG_W) ?
      '1 : MAX_SIG_W'((64'd1 << CFG.misr_w) - 64'd1);

  // word index of each register
  localparam logic [INDEX_W-1:0] IDX_ID = 10'h000;
  localparam logic [INDEX_W-1:0] IDX_CTRL = 10'h001;
  localparam logic [INDEX_W-1:0] IDX_RUN_CFG = 10'h002;
  localparam logic [INDEX_W-1:0] IDX_STATUS = 10'h003;
  localparam logic [INDEX_W-1:0] IDX_EVENT = 10'h004;
  localparam logic [INDEX_W-1:0] IDX_IRQ_EN = 10'h005;
  localparam logic [INDEX_W-1:0] IDX_RUN_STATUS = 10'h006;
  localparam logic [INDEX_W-1:0] IDX_RUN_SIG0 = 10'h007;
  localparam logic [INDEX_W-1:0] IDX_RUN_SIG1 = 10'h008;
  localparam logic [INDEX_W-1:0] IDX_ERR = 10'h009;
  localparam logic [INDEX_W-1:0] IDX_SLICE_PERIOD = 10'h00A;
  localparam logic [INDEX_W-1:0] IDX_QSC_TIMEOUT = 10'h00B;
  localparam logic [INDEX_W-1:0] IDX_SEG_EN = 10'h00C;
  localparam logic [INDEX_W-1:0] IDX_DEFER_CNT = 10'h00D;
  localparam logic [INDEX_W-1:0] IDX_POST_RESULT = 10'h00E;
  localparam logic [INDEX_W-1:0] IDX_ENTRY0 = 10'h010;
  localparam logic [INDEX_W-1:0] IDX_ENTRY5 = 10'h015;
  localparam logic [INDEX_W-1:0] IDX_DUMP_INFO = 10'h018;
  localparam logic [INDEX_W-1:0] IDX_DUMP0 = 10'h019;
  localparam logic [INDEX_W-1:0] IDX_DUMP1 = 10'h01A;
  localparam logic [INDEX_W-1:0] IDX_DUMP_POP = 10'h01B;
  localparam logic [INDEX_W-1:0] IDX_SEG0 = 10'h020;

  // words of a segment record
  localparam logic [1:0] SEG_WORD_STATUS = 2'd0;
  localparam logic [1:0] SEG_WORD_SIG0 = 2'd1;
  localparam logic [1:0] SEG_WORD_SIG1 = 2'd2;

  // register fields
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned ERR_ERR = 0;
  localparam int unsigned ERR_FENCE = 1;

  localparam int unsigned EV_RUN_DONE = 0;
  localparam int unsigned EV_FAIL = 1;
  localparam int unsigned EV_ABORTED = 2;
  localparam int unsigned EV_DEFER = 3;
  localparam int unsigned EV_QSC_TIMEOUT = 4;
  localparam int unsigned EV_POST_DONE = 5;
  localparam int unsigned EV_CMD_REJECT = 6;
  localparam int unsigned EV_SLICE_DONE = 7;

  typedef struct packed {
    logic                   from_regs;
    logic [ENTRY_IDX_W-1:0] entry;
    logic [SEG_IDX_W-1:0]   seg;
  } run_cfg_t;

  typedef struct packed {
    logic                   from_regs;
    logic [ENTRY_IDX_W-1:0] entry;
    logic [SEG_IDX_W-1:0]   seg;
    logic                   busy;
    logic                   done;
    cmb_lbist_outcome_e     outcome;
  } run_status_t;

  typedef struct packed {
    logic [15:0]            fail_cnt;
    logic [ENTRY_IDX_W-1:0] fail_entry;
    cmb_lbist_outcome_e     status;
  } seg_record_t;

  // register selected by an access
  typedef struct packed {
    logic       mapped;
    logic       ctrl;
    logic       run_cfg;
    logic       events;
    logic       irq_en;
    logic       err;
    logic       slice_period;
    logic       qsc_timeout;
    logic       seg_en;
    logic       dump_pop;
    logic       entry;
    logic [2:0] entry_word;
  } decode_t;

  function automatic decode_t decode(logic [INDEX_W-1:0] index);
    decode_t dec;
    dec = '0;
    dec.mapped = 1'b1;
    dec.entry_word = index[2:0];
    unique case (index)
      IDX_CTRL: dec.ctrl = 1'b1;
      IDX_RUN_CFG: dec.run_cfg = 1'b1;
      IDX_EVENT: dec.events = 1'b1;
      IDX_IRQ_EN: dec.irq_en = 1'b1;
      IDX_ERR: dec.err = 1'b1;
      IDX_SLICE_PERIOD: dec.slice_period = 1'b1;
      IDX_QSC_TIMEOUT: dec.qsc_timeout = 1'b1;
      IDX_SEG_EN: dec.seg_en = 1'b1;
      IDX_DUMP_POP: dec.dump_pop = 1'b1;
      IDX_ID, IDX_STATUS, IDX_RUN_STATUS, IDX_RUN_SIG0, IDX_RUN_SIG1, IDX_DEFER_CNT,
          IDX_POST_RESULT, IDX_DUMP_INFO, IDX_DUMP0, IDX_DUMP1:
      ;
      default: begin
        if (index >= IDX_ENTRY0 && index <= IDX_ENTRY5) begin
          dec.entry = 1'b1;
        end else begin
          dec.mapped = index[INDEX_W-1:5] == IDX_SEG0[INDEX_W-1:5] && 32'(index[4:2]) < NSEG &&
              index[1:0] != 2'd3;
        end
      end
    endcase
    return dec;
  endfunction

  // apb request
  // The request and its decode are taken in the setup phase so that the access cycle starts
  // from flops. A transfer taken in its access phase had its setup phase caught by rst_ni, and
  // is answered with an error and no effect.
  logic                  apb_take;
  logic                  apb_req_q;
  logic                  apb_ready_q;
  logic                  apb_write_q;
  logic    [INDEX_W-1:0] apb_index_q;
  logic    [       31:0] apb_wdata_q;
  logic                  apb_strb_ok_q;
  logic                  apb_lost_q;
  decode_t               apb_dec_q;

  assign apb_take = psel_i & ~apb_req_q & ~apb_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) apb_req_q <= 1'b0;
    else apb_req_q <= apb_take;
  end

  always_ff @(posedge clk_i) begin
    if (apb_take) begin
      apb_write_q   <= pwrite_i;
      apb_index_q   <= paddr_i[11:2];
      apb_wdata_q   <= pwdata_i;
      apb_strb_ok_q <= pstrb_i == 4'hF;
      apb_lost_q    <= penable_i;
      apb_dec_q     <= decode(paddr_i[11:2]);
    end
  end

  // bridge request
  // The bridge holds its request fields from the cycle its valid rises, so the decode is
  // registered and the access is served from the second cycle of the request.
  logic    tap_ack_q;
  logic    tap_seen_q;
  decode_t tap_dec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tap_seen_q <= 1'b0;
    else tap_seen_q <= tap_req_i.valid & ~tap_ack_q;
  end

  always_ff @(posedge clk_i) begin
    tap_dec_q <= decode(tap_req_i.addr[11:2]);
  end

  // access select, apb first
  logic                  apb_access;
  logic                  tap_access;
  logic                  acc_valid;
  logic                  acc_write;
  logic    [INDEX_W-1:0] acc_index;
  decode_t               acc_dec;
  logic    [       31:0] acc_wdata;
  logic                  acc_strb_ok;

  assign apb_access  = apb_req_q;
  assign tap_access  = tap_req_i.valid & tap_seen_q & ~tap_ack_q & ~apb_access;
  assign acc_valid   = (apb_access & ~apb_lost_q) | tap_access;
  assign acc_write   = apb_access ? apb_write_q : tap_req_i.write;
  assign acc_index   = apb_access ? apb_index_q : tap_req_i.addr[11:2];
  assign acc_dec     = apb_access ? apb_dec_q : tap_dec_q;
  assign acc_wdata   = apb_access ? apb_wdata_q : tap_req_i.wdata;
  assign acc_strb_ok = ~apb_access | apb_strb_ok_q;

  // register state
  run_cfg_t                                               run_cfg_q;
  logic             [      NUM_EVENTS-1:0]                event_q;
  logic             [      NUM_EVENTS-1:0]                irq_en_q;
  logic                                                   irq_q;
  run_status_t                                            run_status_q;
  logic             [       MAX_SIG_W-1:0]                run_sig_q;
  logic                                                   err_q;
  logic                                                   fence_q;
  logic             [                23:0]                slice_period_q;
  logic                                                   slice_period_we_q;
  logic             [                15:0]                qsc_timeout_q;
  logic             [         MAX_SEG-1:0]                seg_en_q;
  logic             [                15:0]                defer_cnt_q;
  logic             [                15:0]                timeout_cnt_q;
  logic             [         MAX_SEG-1:0]                post_failed_q;
  logic             [         MAX_SEG-1:0]                post_tested_q;
  logic                                                   post_done_q;
  logic             [ENTRY_USED_WORDS-1:0][         31:0] entry_q;
  logic                                                   start_q;
  logic                                                   abort_q;
  seg_record_t      [            NSEG-1:0]                seg_record_q;
  logic             [            NSEG-1:0][MAX_SIG_W-1:0] seg_sig_q;

  // the software run is active from an accepted start to its result
  logic                                                   run_active;
  cmb_lbist_entry_t                                       regs_entry;

  assign run_active           = run_status_q.busy;
  assign regs_entry.ctl       = cmb_lbist_ctl_word_t'(entry_q[0]);
  assign regs_entry.seed      = entry_q[1];
  assign regs_entry.mask      = {entry_q[3], entry_q[2]};
  assign regs_entry.signature = {entry_q[5], entry_q[4]};

  // segment records
  logic [2:0] seg_index;
  logic [1:0] seg_word;
  logic       seg_mapped;

  assign seg_index = acc_index[4:2];
  assign seg_word = acc_index[1:0];
  assign seg_mapped = acc_index[INDEX_W-1:5] == IDX_SEG0[INDEX_W-1:5] && 32'(seg_index) < NSEG &&
      seg_word != 2'd3;

  // readable words padded to a power of two, so that no index runs past an array
  logic [        7:0][         31:0] entry_words;
  logic [MAX_SEG-1:0][         31:0] seg_status_words;
  logic [MAX_SEG-1:0][MAX_SIG_W-1:0] seg_sig_words;

  always_comb begin
    entry_words      = '0;
    seg_status_words = '0;
    seg_sig_words    = '0;
    for (int unsigned i = 0; i < ENTRY_USED_WORDS; i++) entry_words[i] = entry_q[i];
    for (int unsigned s = 0; s < NSEG; s++) begin
      seg_status_words[s][2:0]   = seg_record_q[s].status;
      seg_status_words[s][7:4]   = seg_record_q[s].fail_entry;
      seg_status_words[s][11:8]  = hw_i.next_entry[s];
      seg_status_words[s][31:16] = seg_record_q[s].fail_cnt;
      seg_sig_words[s]           = seg_sig_q[s];
    end
  end

  // read mux
  logic        read_mapped;
  logic [31:0] read_word;

  always_comb begin
    read_mapped = 1'b1;
    read_word   = '0;
    unique case (acc_index)
      IDX_ID: read_word = ID_VALUE;
      IDX_CTRL, IDX_DUMP_POP: ;
      IDX_RUN_CFG: read_word = 32'({run_cfg_q.from_regs, run_cfg_q.entry, 1'b0, run_cfg_q.seg});
      IDX_STATUS: begin
        read_word[0]    = run_active;
        read_word[1]    = hw_i.post_busy;
        read_word[2]    = hw_i.logic_ready;
        read_word[3]    = err_q;
        read_word[4]    = fence_q;
        read_word[5]    = hw_i.window;
        read_word[6]    = hw_i.slice_busy;
        read_word[7]    = hw_i.test_busy;
        read_word[10:8] = hw_i.test_seg;
        read_word[11]   = hw_i.dump_busy;
      end
      IDX_EVENT: read_word = 32'(event_q);
      IDX_IRQ_EN: read_word = 32'(irq_en_q);
      IDX_RUN_STATUS: begin
        read_word[2:0]   = run_status_q.outcome;
        read_word[3]     = run_status_q.done;
        read_word[4]     = run_status_q.busy;
        read_word[10:8]  = run_status_q.seg;
        read_word[15:12] = run_status_q.entry;
        read_word[16]    = run_status_q.from_regs;
      end
      IDX_RUN_SIG0: read_word = run_sig_q[31:0];
      IDX_RUN_SIG1: read_word = run_sig_q[63:32];
      IDX_ERR: read_word = 32'({fence_q, err_q});
      IDX_SLICE_PERIOD: read_word = 32'(slice_period_q);
      IDX_QSC_TIMEOUT: read_word = 32'(qsc_timeout_q);
      IDX_SEG_EN: read_word = 32'(seg_en_q);
      IDX_DEFER_CNT: read_word = {timeout_cnt_q, defer_cnt_q};
      IDX_POST_RESULT: read_word = 32'({post_done_q, post_tested_q, post_failed_q});
      IDX_DUMP_INFO: begin
        read_word[LEN_W-1:0] = hw_i.dump.index;
        read_word[18:16]     = hw_i.dump.count;
        read_word[31]        = hw_i.dump.valid;
      end
      IDX_DUMP0: read_word = hw_i.dump.slice[31:0];
      IDX_DUMP1: read_word = hw_i.dump.slice[63:32];
      default: begin
        if (acc_index >= IDX_ENTRY0 && acc_index <= IDX_ENTRY5) begin
          read_word = entry_words[acc_index[2:0]];
        end else if (seg_mapped) begin
          unique case (seg_word)
            SEG_WORD_STATUS: read_word = seg_status_words[seg_index];
            SEG_WORD_SIG0: read_word = seg_sig_words[seg_index][31:0];
            SEG_WORD_SIG1: read_word = seg_sig_words[seg_index][63:32];
            default: ;
          endcase
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  // write rules
  logic writable;
  logic rule_refuse;
  logic start_bad;
  logic refuse;
  logic wr_ok;

  assign start_bad = run_active | ~hw_i.logic_ready | 32'(run_cfg_q.seg) >= NSEG |
      (~run_cfg_q.from_regs & 32'(run_cfg_q.entry) >= CFG.entries) |
      (run_cfg_q.from_regs & ~entry_legal(
      regs_entry
  ));

  assign writable = acc_dec.ctrl | acc_dec.run_cfg | acc_dec.events | acc_dec.irq_en |
      acc_dec.err | acc_dec.slice_period | acc_dec.qsc_timeout | acc_dec.seg_en |
      acc_dec.dump_pop | acc_dec.entry;
  assign rule_refuse = (acc_dec.ctrl & acc_wdata[CTRL_START] & start_bad) |
      ((acc_dec.run_cfg | acc_dec.entry) & run_active);
  assign refuse = acc_valid &
      (~acc_dec.mapped | (acc_write & (~writable | ~acc_strb_ok | rule_refuse)));
  assign wr_ok = acc_valid & acc_write & writable & acc_strb_ok & ~rule_refuse;

  // decoded writes
  logic ctrl_write;
  logic start;
  logic abort;
  logic pop;
  logic entry_write;
  logic err_write;
  logic event_write;

  assign ctrl_write = wr_ok & acc_dec.ctrl;
  assign start = ctrl_write & acc_wdata[CTRL_START];
  assign abort = ctrl_write & acc_wdata[CTRL_ABORT] & run_active;
  assign pop         = acc_valid & acc_write & acc_strb_ok & acc_dec.dump_pop &
      acc_wdata[0] & hw_i.dump.valid;
  assign entry_write = wr_ok & acc_dec.entry;
  assign err_write = wr_ok & acc_dec.err;
  assign event_write = wr_ok & acc_dec.events;

  // results
  // Records, signatures and the error outputs are taken from the run control's results, which
  // leave registers. The scheduler's merged result also carries deferrals and aborts of waiting
  // runs, decided late in the cycle from qsc_ack_i, and only reaches the run status and events.
  cmb_lbist_result_t run_result;
  cmb_lbist_result_t test_result;
  logic              sw_result;
  logic              sw_test;
  logic              post_test;
  logic              slice_test;
  logic              executed;
  logic              failed;
  logic              recorded;

  assign run_result = hw_i.result;
  assign test_result = ctrl_result_i;
  assign sw_result = run_result.valid & (run_result.origin == ORIGIN_SW);
  assign sw_test = test_result.valid & (test_result.origin == ORIGIN_SW);
  assign post_test = test_result.valid & (test_result.origin == ORIGIN_POST);
  assign slice_test = test_result.valid & (test_result.origin == ORIGIN_SLICE);
  assign executed = test_result.outcome == OUT_PASS || test_result.outcome == OUT_FAIL;
  assign failed = test_result.valid &
      (test_result.outcome == OUT_FAIL || test_result.outcome == OUT_NOT_RUN);
  assign recorded = test_result.valid & (executed || test_result.outcome == OUT_NOT_RUN ||
                                         (test_result.outcome == OUT_ABORTED && test_result.isolated));

  // events, a set wins over a clear of the same cycle
  logic [NUM_EVENTS-1:0] event_set;
  logic [NUM_EVENTS-1:0] event_clear;
  logic [NUM_EVENTS-1:0] event_d;
  logic [NUM_EVENTS-1:0] irq_en_d;

  always_comb begin
    event_set = '0;
    event_set[EV_RUN_DONE] = sw_result;
    event_set[EV_FAIL] = failed;
    event_set[EV_ABORTED] = sw_result & (run_result.outcome == OUT_ABORTED);
    event_set[EV_DEFER] = hw_i.defer_evt;
    event_set[EV_QSC_TIMEOUT] = hw_i.timeout_evt;
    event_set[EV_POST_DONE] = hw_i.post_done_evt;
    event_set[EV_CMD_REJECT] = refuse;
    event_set[EV_SLICE_DONE] = slice_test & executed;
    event_clear = event_write ? acc_wdata[NUM_EVENTS-1:0] : '0;
    event_d = (event_q & ~event_clear) | event_set;
    irq_en_d = (wr_ok && acc_dec.irq_en) ? acc_wdata[NUM_EVENTS-1:0] : irq_en_q;
  end

  // settings and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cfg_q         <= '0;
      event_q           <= '0;
      irq_en_q          <= '0;
      irq_q             <= 1'b0;
      slice_period_q    <= '0;
      slice_period_we_q <= 1'b0;
      qsc_timeout_q     <= QSC_TIMEOUT_RESET;
      seg_en_q          <= SEG_BITS;
      entry_q           <= '0;
    end else begin
      event_q           <= event_d;
      irq_en_q          <= irq_en_d;
      irq_q             <= |(event_d & irq_en_d);
      slice_period_we_q <= wr_ok & acc_dec.slice_period;
      if (wr_ok && acc_dec.run_cfg) begin
        run_cfg_q.seg       <= acc_wdata[2:0];
        run_cfg_q.entry     <= acc_wdata[7:4];
        run_cfg_q.from_regs <= acc_wdata[8];
      end
      if (wr_ok && acc_dec.slice_period) slice_period_q <= acc_wdata[23:0];
      if (wr_ok && acc_dec.qsc_timeout) qsc_timeout_q <= acc_wdata[15:0];
      if (wr_ok && acc_dec.seg_en) seg_en_q <= acc_wdata[MAX_SEG-1:0] & SEG_BITS;
      for (int unsigned i = 0; i < ENTRY_USED_WORDS; i++) begin
        if (entry_write && 32'(acc_dec.entry_word) == i) entry_q[i] <= acc_wdata;
      end
    end
  end

  // software run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_status_q <= '0;
      run_sig_q    <= '0;
    end else if (start) begin
      run_status_q.outcome   <= OUT_NONE;
      run_status_q.done      <= 1'b0;
      run_status_q.busy      <= 1'b1;
      run_status_q.seg       <= run_cfg_q.seg;
      run_status_q.entry     <= run_cfg_q.entry;
      run_status_q.from_regs <= run_cfg_q.from_regs;
      run_sig_q              <= '0;
    end else begin
      if (sw_result) begin
        run_status_q.outcome <= run_result.outcome;
        run_status_q.done    <= 1'b1;
        run_status_q.busy    <= 1'b0;
      end
      if (sw_test && executed) run_sig_q <= test_result.signature & SIG_BITS;
    end
  end

  // error outputs, a raise wins over a clear of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q   <= 1'b0;
      fence_q <= 1'b0;
    end else begin
      err_q   <= failed | (err_q & ~(err_write & acc_wdata[ERR_ERR]));
      fence_q <= failed | (fence_q & ~(err_write & acc_wdata[ERR_FENCE]));
    end
  end

  // counters and the post result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defer_cnt_q   <= '0;
      timeout_cnt_q <= '0;
      post_failed_q <= '0;
      post_tested_q <= '0;
      post_done_q   <= 1'b0;
    end else begin
      if (hw_i.defer_inc && defer_cnt_q != '1) defer_cnt_q <= defer_cnt_q + 16'd1;
      if (hw_i.timeout_evt && timeout_cnt_q != '1) timeout_cnt_q <= timeout_cnt_q + 16'd1;
      if (post_test && (ctrl_result_last_i || test_result.outcome == OUT_NOT_RUN)) begin
        post_tested_q[test_result.seg] <= 1'b1;
      end
      if (post_test && failed) post_failed_q[test_result.seg] <= 1'b1;
      if (hw_i.post_done_evt) begin
        post_tested_q <= SEG_BITS;
        post_done_q   <= 1'b1;
      end
    end
  end

  // segment records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_record_q <= '0;
      seg_sig_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NSEG; s++) begin
        if (recorded && 32'(test_result.seg) == s) begin
          seg_record_q[s].status <= test_result.outcome;
          if (executed) seg_sig_q[s] <= test_result.signature & SIG_BITS;
          if (failed) begin
            seg_record_q[s].fail_entry <= test_result.entry;
            if (seg_record_q[s].fail_cnt != '1) begin
              seg_record_q[s].fail_cnt <= seg_record_q[s].fail_cnt + 16'd1;
            end
          end
        end
      end
    end
  end

  // commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      start_q <= start;
      abort_q <= abort;
    end
  end

  // responses
  logic        apb_err_q;
  logic        rsp_err_q;
  logic [31:0] rsp_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_ready_q <= 1'b0;
      apb_err_q   <= 1'b0;
      tap_ack_q   <= 1'b0;
      rsp_err_q   <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      apb_ready_q <= apb_access;
      apb_err_q   <= apb_access & (apb_lost_q | refuse);
      tap_ack_q   <= tap_access;
      if (acc_valid) begin
        rsp_err_q   <= refuse;
        rsp_rdata_q <= (acc_write || !acc_dec.mapped) ? '0 : read_word;
      end else if (apb_access) begin
        rsp_rdata_q <= '0;
      end
    end
  end

  assign pready_o        = apb_ready_q;
  assign pslverr_o       = apb_err_q;
  assign prdata_o        = rsp_rdata_q;
  assign tap_ack_o       = tap_ack_q;
  assign tap_rsp_o.err   = rsp_err_q;
  assign tap_rsp_o.rdata = rsp_rdata_q;

  // unit outputs
  always_comb begin
    sw_o                 = '0;
    sw_o.start           = start_q;
    sw_o.run_seg         = run_cfg_q.seg;
    sw_o.run_entry       = run_cfg_q.entry;
    sw_o.run_from_regs   = run_cfg_q.from_regs;
    sw_o.abort           = abort_q;
    sw_o.entry           = regs_entry;
    sw_o.slice_period    = slice_period_q;
    sw_o.slice_period_we = slice_period_we_q;
    sw_o.qsc_timeout     = qsc_timeout_q;
    sw_o.seg_en          = seg_en_q;
    // The pop leaves unregistered, so that an access served in the next cycle already sees the
    // new head. A DUMP_POP write can only be refused for its strobe, which the decode includes.
    sw_o.dump_pop        = pop;
  end

  assign lbist_err_o = err_q;
  assign eng_fence_o = fence_q;
  assign irq_o       = irq_q;

  // tap status snapshot, from one cycle
  logic [STATUS_W-1:0] status_word_q;
  logic [STATUS_W-1:0] status_word_d;

  always_comb begin
    status_word_d        = '0;
    status_word_d[3]     = run_status_q.busy;
    status_word_d[4]     = run_status_q.done;
    status_word_d[5]     = run_status_q.outcome == OUT_PASS;
    status_word_d[6]     = run_status_q.outcome == OUT_FAIL || run_status_q.outcome == OUT_NOT_RUN;
    status_word_d[7]     = hw_i.logic_ready;
    status_word_d[8]     = hw_i.post_busy;
    status_word_d[9]     = err_q;
    status_word_d[12:10] = run_status_q.seg;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) status_word_q <= '0;
    else status_word_q <= status_word_d;
  end

  assign status_word_o = status_word_q;

`ifndef SYNTHESIS
  // apb
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_q |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   psel_i && penable_i && !pready_o |=> psel_i && penable_i &&
                   $stable(
      {pwrite_i, paddr_i, pwdata_i, pstrb_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pready_o && (pwrite_i || pslverr_o) |-> prdata_o == '0);

  // the registered decode agrees with the read mux
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_valid |-> acc_dec == decode(
      acc_index
  ) && acc_dec.mapped == read_mapped);

  // bridge
  assert property (@(posedge clk_i) disable iff (!rst_ni) tap_ack_o |-> tap_req_i.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tap_ack_o |=> !tap_ack_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(apb_access && tap_access));

  // commands only from accepted writes
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_o.start |-> $past(wr_ok));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_o.start |-> run_status_q.busy && 32'(sw_o.run_seg) < NSEG);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_o.dump_pop |-> hw_i.dump.valid && wr_ok);

  // one software run at a time, and its result is the one started
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_result |-> run_result.from_regs == run_status_q.from_regs &&
                   run_result.seg == run_status_q.seg);

  // a result of the run control is passed on by the scheduler in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_result.valid |-> run_result == test_result);
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_result |-> run_status_q.busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !run_status_q.busy);

  // sticky outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed |=> lbist_err_o && eng_fence_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(event_q & irq_en_q));
`endif

endmodule
