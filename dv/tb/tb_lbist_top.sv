module tb_lbist_top;

  timeunit 1ps; timeprecision 1ps;

  import cmb_lbist_pkg::*;

`ifdef LBIST_SMALL
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_SMALL;
`elsif LBIST_MIXED
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_MIXED;
`else
  localparam cmb_lbist_cfg_t CFG = LBIST_CFG_DEFAULT;
`endif

  localparam int unsigned NSEG = CFG.num_seg;
  localparam int unsigned NC = CFG.num_chains;
  localparam int unsigned CLK_HALF_PS = 1042;
  localparam int unsigned NARGS = 12;
  localparam int unsigned MAX_REPORTS = 20;

  // clock and run bookkeeping
  logic clk;
  logic rst_n;
  logic post_en;
  longint cycle;
  longint max_cycles;
  int unsigned errors;
  int unsigned command_count;
  string test_name;
  string first_error;
  bit trace;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = !clk;
  end

  // cycle numbers are taken at the falling edge, in the middle of the cycle
  always @(negedge clk) cycle <= cycle + 1;

  // dut ports
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  cmb_lbist_rom_req_t rom_req;
  cmb_lbist_rom_rsp_t rom_rsp;
  logic rom_rsp_valid;
  logic rom_rsp_err;
  logic [31:0] rom_rsp_data;

  logic qsc_req;
  logic qsc_ack;
  logic [NSEG-1:0] seg_live;
  logic job_start;

  logic [NSEG-1:0] seg_test;
  logic [NSEG-1:0] seg_clk_en;
  logic [NSEG-1:0] seg_se;
  logic [NSEG-1:0] seg_xb;
  logic [NSEG-1:0] seg_iso;
  logic [NSEG-1:0] seg_rst_n;
  logic [NC-1:0] scan_in;
  logic [NSEG-1:0][NC-1:0] scan_out;

  logic logic_ready;
  logic lbist_err;
  logic eng_fence;
  logic irq;

  // The netlist is the default configuration and has no parameters.
`ifdef LBIST_NETLIST
  `define LBIST_DUT cmb_lbist_top
`else
  `define LBIST_DUT cmb_lbist_top #(.CFG(CFG))
`endif

  `LBIST_DUT dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tck_i(tck),
      .trst_ni(trst_n),
      .lbist_post_en_i(post_en),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo),
      .tdo_oe_o(tdo_oe),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .rom_req_o(rom_req),
      .rom_rsp_i(rom_rsp),
      .qsc_req_o(qsc_req),
      .qsc_ack_i(qsc_ack),
      .seg_live_i(seg_live),
      .seg_test_o(seg_test),
      .seg_clk_en_o(seg_clk_en),
      .seg_se_o(seg_se),
      .seg_xb_o(seg_xb),
      .seg_iso_o(seg_iso),
      .seg_rst_no(seg_rst_n),
      .scan_in_o(scan_in),
      .scan_out_i(scan_out),
      .logic_ready_o(logic_ready),
      .lbist_err_o(lbist_err),
      .eng_fence_o(eng_fence),
      .irq_o(irq)
  );

  // drivers, ROM and job scheduler
  cmb_apb_driver u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_o(psel),
      .penable_o(penable),
      .pwrite_o(pwrite),
      .paddr_o(paddr),
      .pwdata_o(pwdata),
      .pstrb_o(pstrb),
      .pprot_o(pprot),
      .prdata_i(prdata),
      .pready_i(pready),
      .pslverr_i(pslverr)
  );

  cmb_tap_driver #(
      .HALF_PERIOD_PS(10000)
  ) u_tap (
      .tck_o  (tck),
      .trst_no(trst_n),
      .tms_o  (tms),
      .tdi_o  (tdi),
      .tdo_i  (tdo)
  );

  cmb_lbist_rom_model #(
      .AW(ROM_ADDR_W)
  ) u_rom (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_i(rom_req.valid),
      .req_addr_i(rom_req.addr),
      .rsp_valid_o(rom_rsp_valid),
      .rsp_err_o(rom_rsp_err),
      .rsp_data_o(rom_rsp_data)
  );

  assign rom_rsp = '{valid: rom_rsp_valid, err: rom_rsp_err, data: rom_rsp_data};

  cmb_lbist_jobsched_model #(
      .NSEG(NSEG)
  ) u_jobs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(qsc_req),
      .ack_o(qsc_ack),
      .live_o(seg_live),
      .job_start_o(job_start)
  );

  // engine segments
  event fault_event;
  int unsigned fault_seg;
  int unsigned fault_kind;
  int unsigned fault_chain;
  int unsigned fault_cell;
  bit fault_clear;
  int unsigned seg_errors[NSEG];

  for (genvar s = 0; s < NSEG; s++) begin : g_seg
    cmb_lbist_seg_model #(
        .NC(NC),
        .L(int'(CFG.seg_len[s])),
        .SEG(s),
        .XCHAIN(s == 0)
    ) u_seg (
        .clk_i(clk),
        .test_i(seg_test[s]),
        .clk_en_i(seg_clk_en[s]),
        .se_i(seg_se[s]),
        .xb_i(seg_xb[s]),
        .iso_i(seg_iso[s]),
        .rst_ni(seg_rst_n[s]),
        .eng_rst_ni(rst_n),
        .scan_in_i(scan_in),
        .scan_out_o(scan_out[s]),
        .func_out_o()
    );

    always @(fault_event) begin
      if (fault_seg == s) begin
        if (fault_clear) u_seg.clear_faults();
        else u_seg.set_fault(int'(fault_kind), int'(fault_chain), int'(fault_cell));
      end
    end

    always @(posedge clk) begin
      seg_errors[s] <= int'(u_seg.clamp_error) + int'(u_seg.reset_error) + int'(u_seg.gate_error);
    end
  end

  // checks
  function automatic void fail(string what);
    errors++;
    if (first_error == "") first_error = what;
    if (errors <= 200) $display("ERROR %0t ps, command %0d: %s", $time, command_count, what);
  endfunction

  function automatic void check_value(logic [255:0] seen, logic [255:0] expected,
                                      logic [255:0] care, string what);
    if (((seen ^ expected) & care) !== '0) begin
      fail($sformatf("%s: expected %h care %h seen %h", what, expected, care, seen));
    end
  endfunction

  // Outputs at their reset values while rst_ni is low, and known once it is high.
  bit x_reported;
  bit reset_reported;
  bit rst_n_q;
  bit armed;
  always @(negedge clk) begin
    if (rst_n === 1'b0) armed <= 1'b1;
    if (rst_n === 1'b0 && !rst_n_q && cycle > 0) begin
      if (!reset_reported && ({seg_test, seg_clk_en, seg_se, seg_xb, seg_iso, seg_rst_n,
                               scan_in, qsc_req, rom_req.valid, logic_ready, lbist_err,
                               eng_fence, irq} !== '0 || pready !== 1'b0)) begin
        reset_reported = 1'b1;
        fail($sformatf(
             "outputs not at reset: test %b clk_en %b se %b xb %b iso %b rst_n %b scan_in %h req %b rom %b ready %b err %b fence %b irq %b pready %b",
             seg_test, seg_clk_en, seg_se, seg_xb, seg_iso, seg_rst_n, scan_in, qsc_req,
             rom_req.valid, logic_ready, lbist_err, eng_fence, irq, pready));
      end
    end else if (rst_n === 1'b1 && armed && !x_reported) begin
      if ($isunknown({seg_test, seg_clk_en, seg_se, seg_xb, seg_iso, seg_rst_n, scan_in, qsc_req,
                      rom_req.valid, logic_ready, lbist_err, eng_fence, irq, pready})) begin
        x_reported = 1'b1;
        fail($sformatf(
             "unknown output: test %b clk_en %b se %b xb %b iso %b rst_n %b scan_in %h req %b rom %b ready %b err %b fence %b irq %b pready %b",
             seg_test, seg_clk_en, seg_se, seg_xb, seg_iso, seg_rst_n, scan_in, qsc_req,
             rom_req.valid, logic_ready, lbist_err, eng_fence, irq, pready));
      end
      if (rom_req.valid === 1'b1 && $isunknown(rom_req.addr)) begin
        x_reported = 1'b1;
        fail("rom_req_o address unknown");
      end
    end
  end

  // segment rules
  property p_one_isolated;
    @(negedge clk) disable iff (rst_n !== 1'b1 || !armed) $onehot0(seg_iso);
  endproperty
  property p_test_inside_iso;
    @(negedge clk) disable iff (rst_n !== 1'b1 || !armed) (seg_test & ~seg_iso) == '0;
  endproperty
  property p_clocks_inside_test;
    @(negedge clk) disable iff (rst_n !== 1'b1 || !armed) ((seg_clk_en | seg_se) & ~seg_test) == '0;
  endproperty
  property p_xb_with_iso;
    @(negedge clk) disable iff (rst_n !== 1'b1 || !armed) seg_xb == seg_iso;
  endproperty
  property p_test_in_window;
    @(negedge clk) disable iff (rst_n !== 1'b1 || !armed)
        (logic_ready && seg_iso != '0) |-> (qsc_req && qsc_ack);
  endproperty

  a_one_isolated :
  assert property (p_one_isolated)
  else fail($sformatf("seg_iso_o %b isolates more than one segment", seg_iso));
  a_test_inside_iso :
  assert property (p_test_inside_iso)
  else fail($sformatf("seg_test_o %b outside seg_iso_o %b", seg_test, seg_iso));
  a_clocks_inside_test :
  assert property (p_clocks_inside_test)
  else fail($sformatf("seg_clk_en_o %b or seg_se_o %b outside seg_test_o %b", seg_clk_en,
                      seg_se, seg_test));
  a_xb_with_iso :
  assert property (p_xb_with_iso)
  else fail($sformatf("seg_xb_o %b differs from seg_iso_o %b", seg_xb, seg_iso));
  a_test_in_window :
  assert property (p_test_in_window)
  else fail($sformatf("segment %b isolated after POST outside a granted window", seg_iso));

  // Facts for the cover points, seen from the ports and the testbench's own
  // state. Each flag stays set once seen; marks are set by the stimulus.
  localparam int unsigned NUM_MARKS = 64;
  logic [NUM_MARKS-1:0] marks;
  bit tap_scanning;
  logic [3:0][1:0] seen_div_caps;
  logic [1:0] seen_gap;
  bit seen_one_cell;
  logic [3:0] seen_stall;
  bit seen_window_held;
  bit seen_grant_used;
  bit seen_given_back;
  bit seen_timeout;
  bit seen_late_release;
  bit seen_ack_at_expiry;
  bit seen_defer_eight;
  bit seen_defer_sixteen;
  bit seen_err_clear_raise;
  logic [5:0] seen_reset_step;
  logic [1:0] seen_trst_tck;

  logic [NSEG-1:0] live_at_ack;
  bit window_tested;
  bit window_fetched;
  int unsigned unused_in_row;
  bit err_clear_q;

  // One record per test, from the rise of seg_iso_o to its fall, in cycles at the
  // falling edge. ref_at is the origin of the fixed cost.
  typedef struct {
    int seg;
    bit post;
    longint ref_at;
    longint iso_rise;
    longint test_rise;
    longint test_fall;
    longint se_rise;
    longint se_fall;
    longint rst_fall;
    longint rst_rise;
    longint held_rise;
    longint iso_fall;
    longint first_strobe;
    longint last_strobe;
    longint first_capture;
    longint group_start;
    int strobes;
    int captures;
    int groups;
    int group_min;
    int group_max;
    int group_size;
    int period_min;
    int period_max;
    int between;
    int between_min;
    int between_max;
    int gap_min;
    int gap_max;
    int launch_min;
    int launch_max;
    int settle_min;
    int settle_max;
    bit shifted;
    bit rst_q;
    bit held;
    bit se_q;
    bit done;
  } test_rec_t;

  test_rec_t recs[$];
  test_rec_t cur;
  bit in_test;
  bit ack_q;
  bit capture_q;
  longint post_ref;
  longint ack_ref;
  longint release_at;
  longint ready_at;

  // last rise of each error output
  bit err_q;
  bit fence_q;
  longint err_at;
  longint fence_at;

  // cycles of the last quiesce window: request rise, acknowledge rise, request fall
  bit req_q;
  longint win_req;
  longint win_ack;
  longint win_fall;

  // unknown scan-out bits of unmasked chains at the strobes of an unload
  int x_seg;
  logic [NC-1:0] x_mask;
  int unsigned x_hits;

  always @(negedge clk) begin
    int s;
    bit strobe;
    bit capture;
    if (rst_n !== 1'b1) begin
      if (rst_n_q && armed) begin
        if (logic_ready !== 1'b1 && !in_test) seen_reset_step[0] = 1'b1;
        if (in_test) begin
          if (cycle - cur.iso_rise < 5) seen_reset_step[1] = 1'b1;
          else if (cur.rst_fall >= 0) seen_reset_step[5] = 1'b1;
          else if (cur.se_rise >= 0 && !cur.se_q) seen_reset_step[3] = 1'b1;
          else if (cur.groups == 0) seen_reset_step[2] = 1'b1;
          else seen_reset_step[4] = 1'b1;
        end
      end
      in_test = 1'b0;
      rst_n_q <= 1'b0;
      ack_q <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      if (!rst_n_q) begin
        release_at = cycle;
        post_ref = cycle;
        ready_at = -1;
      end
      if (logic_ready === 1'b1 && ready_at < 0) ready_at = cycle;
      if (lbist_err === 1'b1 && !err_q) err_at = cycle;
      if (eng_fence === 1'b1 && !fence_q) fence_at = cycle;
      if (qsc_ack === 1'b1 && !ack_q) begin
        ack_ref = cycle;
        win_ack = cycle;
      end
      if (qsc_req === 1'b1 && !req_q) begin
        win_req = cycle;
        win_ack = -1;
        win_fall = -1;
      end
      if (qsc_req !== 1'b1 && req_q) win_fall = cycle;

      if (!in_test && seg_iso != '0) begin
        s = 0;
        for (int i = 0; i < NSEG; i++) if (seg_iso[i]) s = i;
        cur = '{default: -1};
        cur.seg = s;
        cur.post = logic_ready !== 1'b1;
        cur.ref_at = cur.post ? post_ref : ack_ref;
        cur.iso_rise = cycle;
        cur.strobes = 0;
        cur.captures = 0;
        cur.groups = 0;
        cur.group_min = 0;
        cur.group_max = 0;
        cur.group_size = 0;
        cur.period_min = 0;
        cur.period_max = 0;
        cur.between = 0;
        cur.between_min = 0;
        cur.between_max = 0;
        cur.gap_min = 0;
        cur.gap_max = 0;
        cur.launch_min = 0;
        cur.launch_max = 0;
        cur.settle_min = 0;
        cur.settle_max = 0;
        cur.shifted = 1'b0;
        cur.held = seg_rst_n[s] !== 1'b1;
        cur.rst_q = 1'b0;
        cur.se_q = 1'b0;
        cur.done = 1'b0;
        in_test = 1'b1;
      end

      if (in_test) begin
        s = cur.seg;
        if (seg_iso[s] !== 1'b1) begin
          cur.iso_fall = cycle;
          cur.done = 1'b1;
          if (cur.group_size != 0) close_group();
          recs.push_back(cur);
          cover_test(cur);
          in_test = 1'b0;
          if (logic_ready !== 1'b1) post_ref = cycle;
        end else begin
          if (seg_test[s] === 1'b1 && cur.test_rise < 0) cur.test_rise = cycle;
          if (seg_test[s] !== 1'b1 && cur.test_rise >= 0 && cur.test_fall < 0) begin
            cur.test_fall = cycle;
          end
          if (seg_se[s] === 1'b1 && cur.se_rise < 0) cur.se_rise = cycle;
          if (seg_se[s] !== 1'b1 && cur.se_q) cur.se_fall = cycle;
          cur.se_q = seg_se[s] === 1'b1;
          if (cur.held && seg_rst_n[s] === 1'b1 && cur.held_rise < 0) cur.held_rise = cycle;
          if (seg_rst_n[s] !== 1'b1 && cur.rst_q && cur.rst_fall < 0) cur.rst_fall = cycle;
          cur.rst_q = seg_rst_n[s] === 1'b1;
          if (seg_rst_n[s] === 1'b1 && cur.rst_fall >= 0 && cur.rst_rise < 0) cur.rst_rise = cycle;

          strobe  = seg_clk_en[s] === 1'b1 && seg_se[s] === 1'b1;
          capture = seg_clk_en[s] === 1'b1 && seg_se[s] !== 1'b1;
          // distances between strobes of one shift, from a capture group to the
          // first strobe after it, and from the last strobe to the next group
          if (strobe) begin
            if (cur.shifted) spread(cur.gap_min, cur.gap_max, int'(cycle - cur.last_strobe));
            else if (cur.groups != 0) begin
              spread(cur.launch_min, cur.launch_max, int'(cycle - cur.group_start));
            end
            cur.shifted = 1'b1;
            cur.strobes++;
            cur.between++;
            if (cur.first_strobe < 0) cur.first_strobe = cycle;
            cur.last_strobe = cycle;
          end
          if (capture) begin
            cur.captures++;
            if (!capture_q) begin
              if (cur.last_strobe >= 0) begin
                spread(cur.settle_min, cur.settle_max, int'(cycle - cur.last_strobe));
              end
              cur.shifted = 1'b0;
              if (cur.groups != 0) begin
                period(int'(cycle - cur.group_start));
              end else begin
                cur.first_capture = cycle;
              end
              between_captures();
              cur.groups++;
              cur.group_start = cycle;
            end
            cur.group_size++;
          end else if (capture_q) begin
            close_group();
          end
          capture_q <= capture;
        end
      end
    end
    rst_n_q <= rst_n === 1'b1;
    ack_q   <= qsc_ack === 1'b1;
    req_q   <= qsc_req === 1'b1 && rst_n === 1'b1;
    err_q   <= lbist_err === 1'b1 && rst_n === 1'b1;
    fence_q <= eng_fence === 1'b1 && rst_n === 1'b1;
  end

  // An unload strobe of the watched segment must find every unmasked chain known,
  // since the MISR takes that slice. in_test and the record are sampled as the
  // previous falling edge left them, so a capture group has been seen before.
  logic x_unload_strobe;
  logic [NC-1:0] x_scan_out;

  always_comb begin
    x_unload_strobe = 1'b0;
    x_scan_out = '0;
    for (int i = 0; i < NSEG; i++) begin
      if (x_seg == i) begin
        x_unload_strobe = in_test && cur.seg == i && cur.groups != 0 &&
            seg_clk_en[i] === 1'b1 && seg_se[i] === 1'b1;
        x_scan_out = scan_out[i];
      end
    end
  end

  property p_no_x_to_misr;
    @(negedge clk) disable iff (rst_n !== 1'b1 || !armed)
        x_unload_strobe |-> !$isunknown(x_scan_out & ~x_mask);
  endproperty

  a_no_x_to_misr :
  assert property (p_no_x_to_misr)
  else begin
    x_hits++;
    if (x_hits <= MAX_REPORTS) begin
      fail($sformatf("unknown scan-out %b of segment %0d reaches the MISR", x_scan_out, x_seg));
    end
  end

  function automatic void spread(inout int low, inout int high, input int value);
    if (low == 0 || value < low) low = value;
    if (value > high) high = value;
  endfunction

  function automatic void period(int value);
    if (cur.period_min == 0 || value < cur.period_min) cur.period_min = value;
    if (value > cur.period_max) cur.period_max = value;
  endfunction

  function automatic void between_captures();
    if (cur.groups != 0) begin
      if (cur.between_min == 0 || cur.between < cur.between_min) cur.between_min = cur.between;
      if (cur.between > cur.between_max) cur.between_max = cur.between;
    end
    cur.between = 0;
  endfunction

  function automatic void close_group();
    if (cur.group_min == 0 || cur.group_size < cur.group_min) cur.group_min = cur.group_size;
    if (cur.group_size > cur.group_max) cur.group_max = cur.group_size;
    cur.group_size = 0;
  endfunction

  function automatic bit rec_exists(int number);
    if (number >= recs.size()) begin
      fail($sformatf("test %0d not seen, %0d tests since the monitor was cleared", number,
                     recs.size()));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void expect_at(string what, longint seen, longint expected, int number);
    if (seen != expected) begin
      fail($sformatf("test %0d: %s in cycle %0d, expected %0d (I + %0d, seen I + %0d)", number,
                     what, seen, expected, expected - recs[number].iso_rise,
                     seen - recs[number].iso_rise));
    end
  endfunction

  function automatic void expect_count(string what, longint seen, longint expected, int number);
    if (seen != expected) begin
      fail($sformatf("test %0d: %s %0d, expected %0d", number, what, seen, expected));
    end
  endfunction

  // timeline of one test against the test table
  function automatic void check_test(int number, int seg, int len, int div, int gap, int caps,
                                     int patterns, int resets, bit dump);
    test_rec_t r;
    longint a;
    longint e;
    int t;
    if (!rec_exists(number)) return;
    r = recs[number];
    t = len * div + 2 * gap + caps;
    a = r.iso_rise + 5;
    expect_count("segment", r.seg, seg, number);
    expect_at("seg_test_o rise", r.test_rise, r.iso_rise + 1, number);
    if (r.held) expect_at("release of the held reset", r.held_rise, r.iso_rise + 2, number);
    expect_at("seg_se_o rise", r.se_rise, a, number);
    expect_at("first strobe", r.first_strobe, a + gap + div - 1, number);
    expect_at("first capture", r.first_capture, a + 2 * gap + len * div, number);
    expect_count("capture groups", r.groups, patterns, number);
    expect_count("capture pulses", r.captures, patterns * caps, number);
    expect_count("smallest capture group", r.group_min, caps, number);
    expect_count("largest capture group", r.group_max, caps, number);
    if (patterns > 1) begin
      expect_count("shortest pattern period", r.period_min, t, number);
      expect_count("longest pattern period", r.period_max, t, number);
      expect_count("fewest strobes between captures", r.between_min, len, number);
      expect_count("most strobes between captures", r.between_max, len, number);
    end
    expect_count("strobes", r.strobes, len * (patterns + 1), number);
    if (len > 1 && !dump) begin
      expect_count("shortest distance between strobes", r.gap_min, div, number);
      expect_count("longest distance between strobes", r.gap_max, div, number);
    end
    if (!dump) begin
      expect_count("shortest distance from a capture group to the next strobe", r.launch_min,
                   gap + caps + div - 1, number);
      expect_count("longest distance from a capture group to the next strobe", r.launch_max,
                   gap + caps + div - 1, number);
    end
    expect_count("shortest distance from a strobe to the next capture group", r.settle_min,
                 gap + 1, number);
    expect_count("longest distance from a strobe to the next capture group", r.settle_max,
                 gap + 1, number);
    e = dump ? r.se_fall : a + gap + len * div + patterns * t;
    expect_at("seg_se_o fall (E)", r.se_fall, e, number);
    expect_at("last strobe", r.last_strobe, e - 1, number);
    expect_at("seg_rst_no fall", r.rst_fall, e + 1, number);
    expect_at("seg_test_o fall", r.test_fall, e + 2, number);
    expect_at("seg_rst_no rise", r.rst_rise, e + resets + 1, number);
    expect_at("seg_iso_o fall", r.iso_fall, e + resets + 3, number);
  endfunction

  function automatic void check_error_rise(int number);
    longint fall;
    if (!rec_exists(number)) return;
    fall = recs[number].iso_fall;
    if (err_at != fall + 1 || fence_at != fall + 1) begin
      fail($sformatf(
           "lbist_err_o rose %0d and eng_fence_o %0d cycles after the fall of seg_iso_o of test %0d, expected 1",
           err_at - fall, fence_at - fall, number));
    end
  endfunction

  // release of a test cut short, with E = I + e chosen by the case
  function automatic void check_release(int number, int seg, int e, int resets, bit held,
                                        int strobes);
    test_rec_t r;
    longint end_at;
    if (!rec_exists(number)) return;
    r = recs[number];
    end_at = r.iso_rise + e;
    $display("test %0d: %0d strobes, %0d capture pulses, E at I + %0d", number, r.strobes,
             r.captures, e);
    expect_count("segment", r.seg, seg, number);
    if (held) expect_at("release of the held reset", r.held_rise, r.iso_rise + 2, number);
    if (e <= 5) begin
      if (r.se_rise >= 0) expect_at("seg_se_o rise (none expected)", r.se_rise, -1, number);
    end else begin
      expect_at("seg_se_o fall (E)", r.se_fall, end_at, number);
    end
    if (e == 0) begin
      if (r.test_rise >= 0) expect_at("seg_test_o rise (none expected)", r.test_rise, -1, number);
    end else begin
      expect_at("seg_test_o rise", r.test_rise, r.iso_rise + 1, number);
      expect_at("seg_test_o fall", r.test_fall, end_at + 2, number);
    end
    expect_at("seg_rst_no fall", r.rst_fall, end_at + 1, number);
    expect_at("seg_rst_no rise", r.rst_rise, end_at + resets + 1, number);
    expect_at("seg_iso_o fall", r.iso_fall, end_at + resets + 3, number);
    if (strobes >= 0) expect_count("strobes", r.strobes, strobes, number);
  endfunction

  function automatic void measure_period(int number, int expected, string name);
    if (!rec_exists(number)) return;
    $display("MEASURE %s %0d %0d", name, recs[number].period_max, expected);
    if (recs[number].period_min != expected || recs[number].period_max != expected) begin
      fail($sformatf("%s: pattern period %0d to %0d cycles, expected %0d", name,
                     recs[number].period_min, recs[number].period_max, expected));
    end
  endfunction

  function automatic void measure_cost(int number, longint pattern_cycles, longint limit,
                                       string name);
    longint cost;
    if (!rec_exists(number)) return;
    cost = recs[number].iso_fall - recs[number].ref_at - pattern_cycles;
    $display("MEASURE %s %0d %0d", name, cost, limit);
    if (recs[number].ref_at < 0) fail($sformatf("%s: no origin for the fixed cost", name));
    if (cost > limit) fail($sformatf("%s: fixed cost %0d cycles, above %0d", name, cost, limit));
  endfunction

  function automatic int unsigned div_index(int div);
    return div == 1 ? 0 : div == 2 ? 1 : div == 4 ? 2 : 3;
  endfunction

  // shape of a test that ended normally, taken back from its own strobes
  function automatic void cover_test(test_rec_t r);
    int caps;
    int gap;
    int div;
    if (r.groups == 0 || r.launch_min == 0 || r.settle_min == 0) return;
    caps = r.group_min;
    gap = r.settle_min - 1;
    div = r.launch_min - gap - caps + 1;
    if (!(div inside {1, 2, 4, 8}) || !(caps inside {1, 2})) return;
    seen_div_caps[div_index(div)][caps-1] = 1'b1;
    if (gap == 1) seen_gap[0] = 1'b1;
    if (gap == 7) seen_gap[1] = 1'b1;
    if (CFG.seg_len[r.seg] == 1) seen_one_cell = 1'b1;
    if (r.gap_max > div) seen_stall[div_index(div)] = 1'b1;
  endfunction

  always @(negedge clk) begin
    if (rst_n === 1'b1 && armed) begin
      if (qsc_ack === 1'b1 && !ack_q) begin
        live_at_ack = seg_live;
        window_tested = 1'b0;
        window_fetched = 1'b0;
        if (win_req >= 0 && u_jobs.timeout_expect != 0) begin
          if (cycle - win_req > longint'(u_jobs.timeout_expect)) seen_timeout = 1'b1;
        end
      end
      if (qsc_req === 1'b1 && qsc_ack === 1'b1 && rom_req.valid === 1'b1) window_fetched = 1'b1;
      if (qsc_req === 1'b1 && qsc_ack === 1'b1 && seg_iso != '0 && !window_tested) begin
        window_tested = 1'b1;
        seen_grant_used = 1'b1;
        if (win_ack - win_req == longint'(u_jobs.timeout_expect)) seen_ack_at_expiry = 1'b1;
      end
      if (qsc_req === 1'b1 && qsc_ack !== 1'b1 && win_req >= 0 && u_jobs.timeout_expect != 0 &&
          cycle - win_req >= longint'(u_jobs.timeout_expect)) begin
        seen_timeout = 1'b1;
      end
      if (qsc_req !== 1'b1 && req_q && win_ack >= 0) begin
        if (cycle == win_ack + 1 && !window_tested) begin
          if (live_at_ack != '0) seen_given_back = 1'b1;
          if (win_ack - win_req > longint'(u_jobs.timeout_expect) &&
              u_jobs.timeout_expect != 0) begin
            seen_late_release = 1'b1;
          end
        end
        if (window_tested && recs.size() != 0 && recs[recs.size()-1].iso_fall < cycle - 1) begin
          seen_window_held = 1'b1;
        end
        if (!window_tested && !window_fetched) unused_in_row++;
        else unused_in_row = 0;
        if (unused_in_row >= 8) seen_defer_eight = 1'b1;
        if (unused_in_row >= 16) seen_defer_sixteen = 1'b1;
      end

      // a clear of ERR whose acting cycle also raised the error again
      if (err_clear_q && lbist_err === 1'b1) seen_err_clear_raise = 1'b1;
      err_clear_q = psel === 1'b1 && penable === 1'b1 && pready !== 1'b1 && pwrite === 1'b1 &&
          paddr == 12'h024 && pwdata[0] === 1'b1 && pstrb == 4'hF;
    end
  end

  always @(negedge trst_n) begin
    if (tap_scanning) seen_trst_tck[tck === 1'b1] = 1'b1;
  end

  // Transfers placed at a cycle counted from a reference (the release of rst_ni or
  // the first access cycle of a transfer) and a port event learnt in an earlier pass
  // over the same stimulus. Offsets are written with PLACE_BIAS added.
  localparam longint PLACE_BIAS = 'h1000;
  longint access_at;
  longint place_ref;
  longint place_event;
  logic [31:0] kept[int];
  bit cond_flag;
  int unsigned cond_seen[2];

  // commands
  int fd;
  logic [255:0] arg[NARGS];

  function automatic bit read_args(int n);
    for (int i = 0; i < n; i++) begin
      if ($fscanf(fd, "%h", arg[i]) != 1) begin
        fail("stimulus ends inside a command");
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic string read_word();
    string text;
    if ($fscanf(fd, "%s", text) != 1) fail("stimulus ends inside a command");
    return text;
  endfunction

  task automatic reset_pulse(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                           bit expected_err);
    bit err;
    #1;
    access_at = cycle + 1;
    u_apb.write_strb(addr, data, strb, err);
    if (err !== expected_err) begin
      fail($sformatf("write %h data %h strobe %h: pslverr %0d, expected %0d", addr, data, strb,
                     err, expected_err));
    end
  endtask

  // Each transfer starts 1 ps after the edge, because under Verilator the previous
  // transfer's psel_o <= 0 would otherwise win over the next setup.
  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output bit err);
    #1;
    access_at = cycle + 1;
    u_apb.read(addr, data, err);
  endtask

  task automatic poll(logic [11:0] addr, logic [31:0] care, logic [31:0] value, longint limit);
    logic [31:0] data;
    bit err;
    longint start;
    start = cycle;
    forever begin
      apb_read(addr, data, err);
      if (err) begin
        fail($sformatf("poll of %h answered with pslverr", addr));
        return;
      end
      if ((data & care) === value) return;
      if (cycle - start > limit) begin
        fail($sformatf("poll of %h: %h & %h not %h within %0d cycles", addr, data, care, value,
                       limit));
        return;
      end
    end
  endtask

  task automatic wait_ready(longint limit);
    longint start;
    start = cycle;
    while (logic_ready !== 1'b1 && cycle - start < limit) @(posedge clk);
    if (logic_ready !== 1'b1) begin
      fail($sformatf("logic_ready_o not seen within %0d cycles", limit));
    end else begin
      // cycle has already counted the falling edge of the cycle that ends here
      $display("logic_ready_o high in cycle %0d after the reset release", cycle - release_at - 1);
    end
  endtask

  task automatic scan_dr(int len, logic [255:0] din, output logic [255:0] dout);
    tap_scanning = 1'b1;
    u_tap.scan_dr(len, din, dout);
    tap_scanning = 1'b0;
  endtask

  // port levels for waits, by code
  function automatic logic port_level(int code, int seg);
    case (code)
      0: return seg_iso[seg];
      1: return seg_test[seg];
      2: return seg_se[seg];
      3: return seg_clk_en[seg];
      4: return seg_rst_n[seg];
      5: return qsc_req;
      6: return qsc_ack;
      7: return logic_ready;
      8: return lbist_err;
      9: return eng_fence;
      10: return irq;
      default: return 1'bx;
    endcase
  endfunction

  // Returns just after the rising edge that ends cycle n + offset, where n is the
  // first cycle in which the port has the value.
  task automatic wait_port(int code, int seg, logic value, int offset, longint limit);
    longint start;
    start = cycle;
    forever begin
      @(negedge clk);
      if (port_level(code, seg) === value) break;
      if (cycle - start > limit) begin
        fail($sformatf("port %0d of segment %0d not %b within %0d cycles", code, seg, value,
                       limit));
        return;
      end
    end
    @(posedge clk);
    repeat (offset) @(posedge clk);
  endtask

  task automatic learn_edge(int code, int seg, logic value, longint limit);
    longint start;
    bit other;
    start = cycle;
    other = 1'b0;
    forever begin
      @(negedge clk);
      if (port_level(code, seg) !== value) other = 1'b1;
      else if (other) break;
      if (cycle - start > limit) begin
        fail($sformatf("port %0d of segment %0d did not change to %b within %0d cycles", code,
                       seg, value, limit));
        @(posedge clk);
        return;
      end
    end
    place_event = cycle - place_ref;
    $display("port %0d of segment %0d is %b from cycle %0d of the reference", code, seg, value,
             place_event);
    @(posedge clk);
  endtask

  // returns just after the edge that begins the setup cycle of a transfer whose
  // first access cycle is the target
  task automatic place_at(longint offset);
    longint target;
    target = place_ref + place_event + offset;
    if (cycle > target - 1) begin
      fail($sformatf("transfer at offset %0d of the event is %0d cycles late", offset,
                     cycle - target + 1));
      return;
    end
    while (cycle < target - 1) @(posedge clk);
  endtask

  function automatic void cond_eval(int op, int slot, logic [31:0] mask, logic [31:0] value);
    bit term;
    if (!kept.exists(slot)) begin
      fail($sformatf("no read kept in slot %0d", slot));
      return;
    end
    term = (kept[slot] & mask) == value;
    case (op)
      0: cond_flag = term;
      1: cond_flag = cond_flag && term;
      default: cond_flag = cond_flag || term;
    endcase
  endfunction

  // accesses and resets beside the command stream
  int unsigned bg_busy;
  int bg_err;

  task automatic write_bg(int unsigned delay, logic [11:0] addr, logic [31:0] data);
    bg_busy++;
    fork
      begin
        bit err;
        repeat (delay) @(posedge clk);
        #1;
        u_apb.write(addr, data, err);
        bg_err = int'(err);
        bg_busy--;
      end
    join_none
  endtask

  task automatic reset_bg(int unsigned delay, int unsigned cycles);
    bg_busy++;
    fork
      begin
        repeat (delay) @(posedge clk);
        reset_pulse(cycles);
        u_jobs.set_timeout(1024);
        bg_busy--;
      end
    join_none
  endtask

  // agreement count of a group of cases
  int unsigned case_errors;
  int unsigned cases_agreed;
  int unsigned cases_run;
  string case_label;

  task automatic run_commands();
    string command;
    string text;
    logic [31:0] data;
    logic [255:0] dout;
    logic [3:0] captured;
    bit err;
    bit wait_cycle;
    forever begin
      if ($fscanf(fd, "%s", command) != 1) begin
        fail("stimulus has no end command");
        return;
      end
      command_count++;
      wait_cycle = 1'b1;
      case (command)
        "end": return;
        "note": begin
          text = read_word();
          $display("%0t ps: %s", $time, text);
          wait_cycle = 1'b0;
        end

        // ports and models
        "strap": if (read_args(1)) post_en = arg[0][0];
        "rst": begin
          if (read_args(1)) reset_pulse(int'(arg[0]));
          u_jobs.set_timeout(1024);
          place_ref = cycle;
          wait_cycle = 1'b0;
        end
        "romclr": begin
          u_rom.clear();
          wait_cycle = 1'b0;
        end
        "romw": begin
          if (read_args(2)) u_rom.set_word(int'(arg[0]), arg[1][31:0]);
          wait_cycle = 1'b0;
        end
        "romerr": begin
          if (read_args(2)) u_rom.set_error(int'(arg[0]), arg[1][0]);
          wait_cycle = 1'b0;
        end
        "romlat": begin
          if (read_args(2)) u_rom.set_latency(int'(arg[0]), int'(arg[1]));
          wait_cycle = 1'b0;
        end
        "fault":
        if (read_args(4)) begin
          fault_seg = int'(arg[0]);
          fault_kind = int'(arg[1]);
          fault_chain = int'(arg[2]);
          fault_cell = int'(arg[3]);
          fault_clear = 1'b0;
          ->fault_event;
          #1;
        end
        "clrf":
        if (read_args(1)) begin
          fault_seg = int'(arg[0]);
          fault_clear = 1'b1;
          ->fault_event;
          #1;
        end
        "qscmode":
        if (read_args(3)) begin
          if (arg[0] == 1) u_jobs.set_never();
          else u_jobs.set_delay(int'(arg[1]), int'(arg[2]));
        end
        "qscdrop": if (read_args(1)) u_jobs.set_drop_delay(int'(arg[0]));
        "qsctmo": if (read_args(1)) u_jobs.set_timeout(int'(arg[0]));
        "live": if (read_args(1)) u_jobs.set_live(arg[0][NSEG-1:0]);
        "liveack": if (read_args(2)) u_jobs.live_at_ack(arg[0][NSEG-1:0], int'(arg[1]) - 1);

        // waits
        "idle": if (read_args(1)) repeat (int'(arg[0])) @(posedge clk);
        "ready": if (read_args(1)) wait_ready(longint'(arg[0]));
        "segrst":
        if (seg_rst_n !== '1) fail($sformatf("seg_rst_no %b with logic_ready_o high", seg_rst_n));
        "outs":
        if (read_args(2)) begin
          check_value(256'({irq, logic_ready, eng_fence, lbist_err}), arg[0], arg[1],
                      "irq_o, logic_ready_o, eng_fence_o, lbist_err_o");
        end

        // registers
        "wr", "wrn": begin
          if (read_args(3)) apb_write(arg[0][11:0], arg[1][31:0], 4'hf, arg[2][0]);
          wait_cycle = command == "wr";
        end
        "wrs": if (read_args(4)) apb_write(arg[0][11:0], arg[1][31:0], arg[2][3:0], arg[3][0]);
        "rd", "rdk":
        if (read_args(command == "rdk" ? 5 : 4)) begin
          apb_read(arg[0][11:0], data, err);
          if (command == "rdk") kept[int'(arg[4])] = data;
          if (((data ^ arg[1][31:0]) & arg[2][31:0]) !== '0) begin
            fail($sformatf("read of %h: expected %h care %h seen %h", arg[0][11:0], arg[1][31:0],
                           arg[2][31:0], data));
          end
          if (err !== arg[3][0]) begin
            fail($sformatf("read of %h: pslverr %0d, expected %0d", arg[0][11:0], err, arg[3][0]));
          end
        end
        "poll": if (read_args(4)) poll(arg[0][11:0], arg[1][31:0], arg[2][31:0], longint'(arg[3]));
        "cond": begin
          if (read_args(4)) cond_eval(int'(arg[0]), int'(arg[1]), arg[2][31:0], arg[3][31:0]);
          wait_cycle = 1'b0;
        end
        "wrc":
        if (read_args(4)) begin
          cond_seen[cond_flag]++;
          apb_write(arg[0][11:0], arg[1][31:0], 4'hf, cond_flag ? arg[2][0] : arg[3][0]);
        end
        "rdc":
        if (read_args(5)) begin
          logic [31:0] value;
          logic [31:0] care;
          cond_seen[cond_flag]++;
          value = cond_flag ? arg[1][31:0] : arg[3][31:0];
          care = cond_flag ? arg[2][31:0] : arg[4][31:0];
          apb_read(arg[0][11:0], data, err);
          if (((data ^ value) & care) !== '0 || err !== 1'b0) begin
            fail($sformatf("read of %h with the kept condition %0d: expected %h care %h seen %h err %0d",
                           arg[0][11:0], cond_flag, value, care, data, err));
          end
        end
        "condis": begin
          if (read_args(1) && cond_flag != arg[0][0]) begin
            fail($sformatf("kept condition %0d, expected %0d", cond_flag, arg[0][0]));
          end
          wait_cycle = 1'b0;
        end
        "condboth": begin
          if (cond_seen[0] == 0 || cond_seen[1] == 0) begin
            fail($sformatf("kept condition true %0d and false %0d times, expected both",
                           cond_seen[1], cond_seen[0]));
          end
          cond_seen = '{0, 0};
          wait_cycle = 1'b0;
        end

        // monitors
        "monclr": recs.delete();
        "tchk":
        if (read_args(9)) begin
          check_test(int'(arg[0]), int'(arg[1]), int'(arg[2]), int'(arg[3]), int'(arg[4]),
                     int'(arg[5]), int'(arg[6]), int'(arg[7]), arg[8][0]);
        end
        "mperiod":
        if (read_args(2)) begin
          text = read_word();
          measure_period(int'(arg[0]), int'(arg[1]), text);
        end
        "mcost":
        if (read_args(3)) begin
          text = read_word();
          measure_cost(int'(arg[0]), longint'(arg[1]), longint'(arg[2]), text);
        end
        "tcount":
        if (read_args(1)) begin
          if (recs.size() != int'(arg[0])) begin
            fail($sformatf("%0d tests seen, expected %0d", recs.size(), arg[0]));
          end
        end
        "readychk":
        if (read_args(1)) begin
          longint expected;
          if (arg[0][0] && recs.size() == 0) begin
            fail("no test seen before logic_ready_o");
          end else begin
            expected = arg[0][0] ? recs[recs.size()-1].iso_fall + 1 : release_at + 2;
            if (ready_at != expected) begin
              fail($sformatf("logic_ready_o rose in cycle %0d after the reset release, expected %0d",
                             ready_at - release_at, expected - release_at));
            end
          end
        end
        "trel":
        if (read_args(6)) begin
          check_release(int'(arg[0]), int'(arg[1]), int'(arg[2]), int'(arg[3]), arg[4][0],
                        arg[5][31] ? -1 : int'(arg[5]));
        end
        "errat": if (read_args(1)) check_error_rise(int'(arg[0]));
        "twait":
        if (read_args(2)) begin
          longint start;
          start = cycle;
          while (recs.size() < int'(arg[0]) && cycle - start < longint'(arg[1])) @(posedge clk);
          if (recs.size() < int'(arg[0])) begin
            fail($sformatf("%0d tests seen within %0d cycles, expected %0d", recs.size(), arg[1],
                           arg[0]));
          end
        end
        "waitport": begin
          if (read_args(5)) begin
            wait_port(int'(arg[0]), int'(arg[1]), arg[2][0], int'(arg[3]), longint'(arg[4]));
          end
          wait_cycle = 1'b0;
        end
        "ref": begin
          place_ref = access_at;
          wait_cycle = 1'b0;
        end
        "learn": begin
          if (read_args(4)) learn_edge(int'(arg[0]), int'(arg[1]), arg[2][0], longint'(arg[3]));
          wait_cycle = 1'b0;
        end
        "learnv": begin
          if (read_args(1)) place_event = longint'(arg[0]);
          wait_cycle = 1'b0;
        end
        "place": begin
          if (read_args(1)) place_at(longint'(arg[0]) - PLACE_BIAS);
          wait_cycle = 1'b0;
        end
        "rstbg": begin
          if (read_args(2)) reset_bg(int'(arg[0]), int'(arg[1]));
          wait_cycle = 1'b0;
        end
        "trstbg": begin
          if (read_args(2)) u_tap.pulse_trst(int'(arg[0]), int'(arg[1]));
          wait_cycle = 1'b0;
        end
        "wrbg": begin
          if (read_args(3)) write_bg(int'(arg[0]), arg[1][11:0], arg[2][31:0]);
          wait_cycle = 1'b0;
        end
        "bgwait": while (bg_busy != 0) @(posedge clk);
        "bgerr":
        if (read_args(1)) begin
          if (arg[0] != 2 && bg_err != int'(arg[0])) begin
            fail($sformatf("background write: pslverr %0d, expected %0d", bg_err, arg[0]));
          end
        end
        "qscwin":
        if (read_args(4)) begin
          if (win_req < 0 || win_ack < 0 || (arg[2][0] && win_fall < 0)) begin
            fail($sformatf("no whole quiesce window seen (request %0d, acknowledge %0d, fall %0d)",
                           win_req, win_ack, win_fall));
          end else begin
            $display("quiesce window: acknowledge %0d cycles after the request, request falls %0d after it",
                     win_ack - win_req, win_fall - win_ack);
            if (arg[0][0] && win_ack - win_req != longint'(arg[1])) begin
              fail($sformatf("acknowledge %0d cycles after the request, expected %0d",
                             win_ack - win_req, arg[1]));
            end
            if (arg[2][0] && win_fall - win_ack != longint'(arg[3])) begin
              fail($sformatf("request falls %0d cycles after the acknowledge, expected %0d",
                             win_fall - win_ack, arg[3]));
            end
          end
        end
        "mark": if (read_args(1)) marks[int'(arg[0])] = 1'b1;
        "xwatch":
        if (read_args(2)) begin
          x_seg  = int'(arg[0]);
          x_mask = arg[1][NC-1:0];
        end

        // groups of cases
        "cbegin": begin
          case_label = read_word();
          case_errors = errors;
          wait_cycle = 1'b0;
        end
        "cend": begin
          cases_run++;
          if (errors == case_errors) cases_agreed++;
          else $display("DISAGREE %s", case_label);
          wait_cycle = 1'b0;
        end
        "agree":
        if (read_args(1)) begin
          $display("AGREE %0d of %0d", cases_agreed, arg[0]);
          if (cases_agreed != int'(arg[0]) || cases_run != int'(arg[0])) begin
            fail($sformatf("%0d of %0d cases agree with the model", cases_agreed, arg[0]));
          end
        end

        // tap
        "tck":
        if (read_args(1)) u_tap.set_half_period(int'(arg[0]));
        "trst": u_tap.reset_trst();
        "tapreset": u_tap.reset_tms();
        "tckidle": if (read_args(1)) u_tap.idle(int'(arg[0]));
        "ir":
        if (read_args(2)) begin
          u_tap.scan_ir(arg[0][3:0], captured);
          if (captured !== arg[1][3:0]) begin
            fail($sformatf("Capture-IR gave %b, expected %b", captured, arg[1][3:0]));
          end
        end
        "dr":
        if (read_args(4)) begin
          scan_dr(int'(arg[0]), arg[1], dout);
          check_value(dout, arg[2], arg[3], $sformatf("DR scan of %0d bits", arg[0]));
        end
        "drpoll":
        if (read_args(6)) begin
          int unsigned tries;
          tries = 0;
          do begin
            scan_dr(int'(arg[0]), arg[1], dout);
            tries++;
          end while (dout[arg[2][7:0]] !== 1'b0 && tries < int'(arg[3]));
          if (dout[arg[2][7:0]] !== 1'b0) begin
            fail($sformatf("chain bit %0d still set after %0d scans", arg[2], tries));
          end
          check_value(dout, arg[4], arg[5], $sformatf("DR scan of %0d bits", arg[0]));
        end
        default: begin
          fail($sformatf("unknown command %s", command));
          return;
        end
      endcase
      if (wait_cycle) @(posedge clk);
    end
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      fail($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test();
    end
  end

  always @(posedge clk) begin
    if (trace) begin
      $display("%0d rst %b iso %b test %b clk_en %b se %b rst_n %b scan_in %h req %b ack %b rom %b %h rsp %b",
               cycle, rst_n, seg_iso, seg_test, seg_clk_en, seg_se, seg_rst_n, scan_in, qsc_req,
               qsc_ack, rom_req.valid, rom_req.addr, rom_rsp.valid);
    end
  end

  function automatic void finish_test();
    int unsigned seg_total;
    seg_total = 0;
    for (int s = 0; s < NSEG; s++) seg_total += seg_errors[s];
    $display("tests seen %0d, quiesce requests %0d, grants %0d, ROM requests %0d", recs.size(),
             u_jobs.requests(), u_jobs.grants(), u_rom.requests());
    if (u_jobs.errors() != 0) fail($sformatf("%0d quiesce handshake errors", u_jobs.errors()));
    if (u_rom.errors() != 0) fail($sformatf("%0d ROM port errors", u_rom.errors()));
    if (u_rom.pending() != 0) fail($sformatf("%0d ROM responses still due", u_rom.pending()));
    if (seg_total != 0) fail($sformatf("%0d segment clamp or reset errors", seg_total));
    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL: %s (%0d errors)", test_name, first_error, errors);
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  initial begin
    string path;
    cycle = 0;
    rst_n = 1'b1;
    post_en = 1'b0;
    errors = 0;
    first_error = "";
    x_reported = 1'b0;
    reset_reported = 1'b0;
    armed = 1'b0;
    in_test = 1'b0;
    post_ref = -1;
    ack_ref = -1;
    release_at = -1;
    x_seg = -1;
    marks = '0;
    tap_scanning = 1'b0;
    seen_div_caps = '0;
    seen_gap = '0;
    seen_one_cell = 1'b0;
    seen_stall = '0;
    seen_window_held = 1'b0;
    seen_grant_used = 1'b0;
    seen_given_back = 1'b0;
    seen_timeout = 1'b0;
    seen_late_release = 1'b0;
    seen_ack_at_expiry = 1'b0;
    seen_defer_eight = 1'b0;
    seen_defer_sixteen = 1'b0;
    seen_err_clear_raise = 1'b0;
    seen_reset_step = '0;
    seen_trst_tck = '0;
    live_at_ack = '0;
    window_tested = 1'b0;
    window_fetched = 1'b0;
    unused_in_row = 0;
    err_clear_q = 1'b0;
    ready_at = -1;
    err_at = -1;
    fence_at = -1;
    win_req = -1;
    win_ack = -1;
    win_fall = -1;
    bg_busy = 0;
    bg_err = 0;
    access_at = 0;
    place_ref = 0;
    place_event = 0;
    cond_flag = 1'b0;
    cond_seen = '{0, 0};
    x_mask = '0;
    x_hits = 0;
    cases_run = 0;
    cases_agreed = 0;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("stim=%s", path)) begin
      fail("no +stim= file given");
      finish_test();
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_test();
    end
    // a falling edge of rst_ni at the start, so that a 2-state run with random
    // flop values also resets asynchronously before the first clock edge
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    run_commands();
    finish_test();
  end

endmodule
