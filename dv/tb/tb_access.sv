module tb;

  timeunit 1ps; timeprecision 1ps;

  import cmb_pkg::*;

  localparam cmb_cfg_t CFG = CMB_CFG_DEFAULT;
  localparam int NUM_MACROS = 24;
  localparam int MAX_ACTIVE = 8;
  localparam int CHAIN_MAX = 256;

  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [3:0] IR_IJTAG = 4'b0100;
  localparam logic [3:0] IR_BYPASS = 4'b1111;

  // register offsets, as read from the register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_RUN_CFG = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_EVENT = 12'h010;
  localparam logic [11:0] A_IRQ_EN = 12'h014;
  localparam logic [11:0] A_BUDGET = 12'h018;
  localparam logic [11:0] A_MASK = 12'h01C;
  localparam logic [11:0] A_SKIP = 12'h020;
  localparam logic [11:0] A_ADDR_LO = 12'h024;
  localparam logic [11:0] A_ADDR_HI = 12'h028;
  localparam logic [11:0] A_CMP_MASK0 = 12'h02C;
  localparam logic [11:0] A_CMP_MASK1 = 12'h030;
  localparam logic [11:0] A_CMP_MASK2 = 12'h034;
  localparam logic [11:0] A_RUN_FAILS = 12'h038;
  localparam logic [11:0] A_CAP_INFO = 12'h03C;
  localparam logic [11:0] A_CAP_EXP0 = 12'h040;
  localparam logic [11:0] A_CAP_READ0 = 12'h04C;
  localparam logic [11:0] A_MACRO_FAIL = 12'h058;
  localparam logic [11:0] A_PROTO_ERR = 12'h05C;
  localparam logic [11:0] A_FUSE_ERR = 12'h060;
  localparam logic [11:0] A_PROG0 = 12'h080;
  localparam logic [11:0] A_FAIL_CNT0 = 12'h100;
  localparam logic [11:0] A_REPAIR0 = 12'h180;
  localparam logic [11:0] A_ANA0 = 12'h200;
  localparam logic [11:0] A_PROPOSAL0 = 12'h280;
  localparam logic [11:0] A_TT_CTRL = 12'h300;
  localparam logic [11:0] A_TT_LO = 12'h304;
  localparam logic [11:0] A_TT_HI = 12'h308;
  localparam logic [11:0] A_TT_STATUS = 12'h30C;
  localparam logic [11:0] A_TT_COUNT0 = 12'h340;
  localparam logic [11:0] A_QSC_TIMEOUT = 12'h3A0;
  localparam logic [11:0] A_SLICE_PERIOD = 12'h3A4;
  localparam logic [11:0] A_ECC_THRESH = 12'h3A8;
  localparam logic [11:0] A_DROPPED = 12'h3AC;
  localparam logic [11:0] A_ECC_CNT0 = 12'h400;
  localparam logic [11:0] A_ORIGIN0 = 12'h480;
  localparam int NUM_HIST = 16;
  localparam logic [31:0] EVENT_ALL = 32'h1FFF;
  localparam logic [31:0] EV_REPAIR = 32'h200;
  localparam logic [31:0] EV_ECC = 32'h400;
  localparam logic [31:0] EV_QSC_TIMEOUT = 32'h1000;


  localparam logic [31:0] ID_VALUE = 32'h434D_4201;
  localparam logic [31:0] EV_CMD_REJECT = 32'h10;

  // clocks
  int unsigned clk_half = 1042;
  int unsigned tck_half = 10000;
  logic clk_i = 1'b0;
  logic tck_i = 1'b0;
  logic clk_run = 1'b1;

  always #(clk_half) clk_i = clk_run ? ~clk_i : clk_i;
  always #(tck_half) tck_i = ~tck_i;

  // dut
  logic rst_ni;
  logic trst_ni;
  logic tms_i;
  logic tdi_i;
  logic tdo_o;
  logic tdo_oe_o;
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
  cmb_bus_req_t bridge_req;
  logic bridge_ack;
  cmb_bus_req_t drv_req;
  cmb_bus_req_t regs_req;
  logic regs_ack;
  cmb_bus_rsp_t regs_rsp;
  logic use_drv;
  logic [BUDGET_W-1:0] post_budget;
  cmb_regs_in_t hw;
  cmb_regs_out_t sw;
  logic irq;
  logic [STATUS_W-1:0] status_word;
  logic [DIAG_W-1:0] diag_word;

  assign regs_req   = use_drv ? drv_req : bridge_req;
  assign bridge_ack = use_drv ? 1'b0 : regs_ack;

  cmb_access #(
      .CFG(CFG)
  ) u_access (
      .tck_i        (tck_i),
      .trst_ni      (trst_ni),
      .tms_i        (tms_i),
      .tdi_i        (tdi_i),
      .tdo_o        (tdo_o),
      .tdo_oe_o     (tdo_oe_o),
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bus_req_o    (bridge_req),
      .bus_ack_i    (bridge_ack),
      .bus_rsp_i    (regs_rsp),
      .status_word_i(status_word),
      .diag_word_i  (diag_word)
  );

  cmb_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .pstrb_i      (pstrb),
      .pprot_i      (pprot),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .tap_req_i    (regs_req),
      .tap_ack_o    (regs_ack),
      .tap_rsp_o    (regs_rsp),
      .post_budget_i(post_budget),
      .hw_i         (hw),
      .sw_o         (sw),
      .irq_o        (irq),
      .status_word_o(status_word),
      .diag_word_o  (diag_word)
  );

  // unit stand-in, controlled by the test thread
  int unsigned run_len = 40;
  logic run_fail_next = 1'b0;
  logic t_post_busy = 1'b0;
  logic t_fuse_busy = 1'b0;
  logic t_mem_ready = 1'b0;
  logic t_wait_release = 1'b0;
  logic t_post_fail = 1'b0;
  logic t_start_ok = 1'b1;
  logic t_run_stopped = 1'b0;
  cmb_capture_t t_capture = '0;
  logic [RUN_FAIL_CNT_W-1:0] t_run_fails = '0;
  logic [MAX_MACROS-1:0] t_macro_fail = '0;
  logic [MAX_MACROS-1:0] t_fuse_err = '0;
  logic [MAX_MACROS-1:0][FAIL_CNT_W-1:0] t_fail_cnt = '0;
  cmb_remap_t [MAX_MACROS-1:0] t_remap = '0;
  logic [MAX_MACROS-1:0] t_proto_bits = '0;
  cmb_ana_t [MAX_MACROS-1:0] t_ana = '0;
  cmb_remap_t [MAX_MACROS-1:0] t_proposal = '0;
  logic t_tt_active = 1'b0;
  logic [MACRO_IDX_W-1:0] t_tt_macro = '0;
  logic [TT_WORD_W-1:0] t_tt_word = '0;
  logic [MAX_HIST-1:0][15:0] t_tt_passes = '0;
  logic [MAX_HIST-1:0][7:0] t_tt_skips = '0;
  logic [MAX_HIST-1:0][7:0] t_tt_fails = '0;
  int unsigned req_tt_fail = 0;
  int unsigned req_tt_pass = 0;
  logic t_repair_busy = 1'b0;
  cmb_origin_t [MAX_MACROS-1:0] t_origin = '0;
  logic [MAX_MACROS-1:0][7:0] t_ecc_cnt = '0;
  logic [MAX_MACROS-1:0] t_dropped = '0;
  int unsigned req_repair = 0;
  int unsigned req_ecc = 0;
  int unsigned req_qsc_timeout = 0;

  int unsigned req_post_done = 0;
  int unsigned req_fuse_err = 0;
  int unsigned req_proto = 0;

  logic m_run_busy;
  logic m_run_fail;
  logic m_run_aborted;
  logic m_run_done_evt;
  int unsigned m_count;
  cmb_elem_t [15:0] m_prog;
  int unsigned ack_post_done = 0;
  int unsigned ack_fuse_err = 0;
  int unsigned ack_proto = 0;
  int unsigned ack_tt_fail = 0;
  int unsigned ack_tt_pass = 0;
  logic m_tt_fail_evt = 1'b0;
  logic m_tt_pass_evt = 1'b0;
  int unsigned ack_repair = 0;
  int unsigned ack_ecc = 0;
  int unsigned ack_qsc_timeout = 0;
  logic m_repair_evt = 1'b0;
  logic m_ecc_evt = 1'b0;
  logic m_qsc_timeout_evt = 1'b0;

  logic m_post_done_evt = 1'b0;
  logic m_fuse_err_evt = 1'b0;
  logic [MAX_MACROS-1:0] m_proto_evt = '0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_run_busy <= 1'b0;
      m_run_fail <= 1'b0;
      m_run_aborted <= 1'b0;
      m_run_done_evt <= 1'b0;
      m_count <= 0;
      m_prog <= '0;
    end else begin
      m_run_done_evt <= 1'b0;
      if (sw.start) begin
        m_run_busy <= 1'b1;
        m_count <= run_len;
        m_run_fail <= 1'b0;
        m_run_aborted <= 1'b0;
      end else if (m_run_busy) begin
        if (sw.abort_run || m_count <= 1) begin
          m_run_busy <= 1'b0;
          m_run_done_evt <= 1'b1;
          m_run_fail <= run_fail_next;
          m_run_aborted <= sw.abort_run;
        end else begin
          m_count <= m_count - 1;
        end
      end
      if (sw.prog_we) m_prog[sw.prog_idx] <= sw.prog_wdata;
    end
  end

  always @(posedge clk_i) begin
    m_post_done_evt <= rst_ni && (req_post_done != ack_post_done);
    m_fuse_err_evt <= rst_ni && (req_fuse_err != ack_fuse_err);
    m_proto_evt <= (rst_ni && req_proto != ack_proto) ? t_proto_bits : '0;
    ack_post_done <= req_post_done;
    ack_fuse_err <= req_fuse_err;
    ack_proto <= req_proto;
    m_tt_fail_evt <= rst_ni && (req_tt_fail != ack_tt_fail);
    m_tt_pass_evt <= rst_ni && (req_tt_pass != ack_tt_pass);
    ack_tt_fail <= req_tt_fail;
    ack_tt_pass <= req_tt_pass;
    m_repair_evt <= rst_ni && (req_repair != ack_repair);
    m_ecc_evt <= rst_ni && (req_ecc != ack_ecc);
    m_qsc_timeout_evt <= rst_ni && (req_qsc_timeout != ack_qsc_timeout);
    ack_repair <= req_repair;
    ack_ecc <= req_ecc;
    ack_qsc_timeout <= req_qsc_timeout;

  end

  always_comb begin
    hw = '0;
    hw.run_busy = m_run_busy;
    hw.run_fail = m_run_fail;
    hw.run_stopped = t_run_stopped;
    hw.run_aborted = m_run_aborted;
    hw.run_done_evt = m_run_done_evt;
    hw.run_fails = t_run_fails;
    hw.post_busy = t_post_busy;
    hw.post_fail = t_post_fail;
    hw.post_done_evt = m_post_done_evt;
    hw.mem_ready = t_mem_ready;
    hw.wait_release = t_wait_release;
    hw.fuse_busy = t_fuse_busy;
    hw.fuse_err_evt = m_fuse_err_evt;
    hw.fuse_err = t_fuse_err;
    hw.start_ok = t_start_ok & ~m_run_busy & ~t_post_busy & ~t_fuse_busy;
    hw.capture = t_capture;
    hw.macro_fail = t_macro_fail;
    hw.fail_cnt = t_fail_cnt;
    hw.proto_err_evt = m_proto_evt;
    hw.remap = t_remap;
    hw.prog = m_prog;
    hw.ana = t_ana;
    hw.proposal = t_proposal;
    hw.tt_active = t_tt_active;
    hw.tt_macro = t_tt_macro;
    hw.tt_word = t_tt_word;
    hw.tt_passes = t_tt_passes;
    hw.tt_skips = t_tt_skips;
    hw.tt_fails = t_tt_fails;
    hw.tt_fail_evt = m_tt_fail_evt;
    hw.tt_pass_evt = m_tt_pass_evt;
    hw.repair_evt = m_repair_evt;
    hw.repair_busy = t_repair_busy;
    hw.origin = t_origin;
    hw.ecc_evt = m_ecc_evt;
    hw.ecc_cnt = t_ecc_cnt;
    hw.qsc_timeout_evt = m_qsc_timeout_evt;
    hw.dropped = t_dropped;

  end

  // monitors
  int unsigned  start_count = 0;
  int unsigned  abort_count = 0;
  int unsigned  release_count = 0;
  int unsigned  tap_acks = 0;
  int unsigned  target_go_count = 0;
  int unsigned  slice_we_count = 0;
  int unsigned  repair_we_count = 0;
  logic [MACRO_IDX_W-1:0] last_repair_idx;
  cmb_remap_t   last_repair_wdata;

  cmb_run_req_t last_run;

  always @(posedge clk_i) begin
    if (rst_ni && sw.start) begin
      start_count <= start_count + 1;
      last_run <= sw.run;
    end
    if (rst_ni && sw.abort_run) abort_count <= abort_count + 1;
    if (rst_ni && sw.release_mem) release_count <= release_count + 1;
    if (rst_ni && regs_ack && !use_drv) tap_acks <= tap_acks + 1;
    if (rst_ni && sw.tt_target_go) target_go_count <= target_go_count + 1;
    if (rst_ni && sw.slice_period_we) slice_we_count <= slice_we_count + 1;
    // the repair manager takes a written repair state at once
    if (rst_ni && sw.repair_we) begin
      repair_we_count <= repair_we_count + 1;
      last_repair_idx <= sw.repair_idx;
      last_repair_wdata <= sw.repair_wdata;
      t_remap[sw.repair_idx] <= sw.repair_wdata;
    end

  end

  // results
  int unsigned n_pass = 0;
  int unsigned n_fail = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $error("check failed: %s", what);
    end
  endtask

  // the bridge presents the word address of the access segment as a byte address
  always @(posedge clk_i) begin
    if (rst_ni && bridge_req.valid && bridge_ack) begin
      check(bridge_req.addr[1:0] == 2'b00, "bridge byte address is word aligned");
    end
  end

  task automatic clk_wait(input int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic tck_wait(input int n);
    repeat (n) @(posedge tck_i);
  endtask

  // apb master
  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    waits = 0;
    @(posedge clk_i);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strb : 4'h0;
    pprot <= 3'($urandom);
    @(posedge clk_i);
    penable <= 1'b1;
    forever begin
      @(posedge clk_i);
      if (pready) break;
      waits++;
    end
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwdata <= 32'($urandom);
    check(waits == 1, $sformatf("one wait state at %h", addr));
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit exp_err);
    logic [31:0] rdata;
    bit err;
    apb_xfer(1'b1, addr, data, 4'hF, rdata, err);
    check(err == exp_err, $sformatf(
          "write %h = %h error %0d, expected %0d", addr, data, err, exp_err));
    check(rdata == '0, $sformatf("write %h returns zero data", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_xfer(1'b0, addr, '0, 4'h0, data, err);
    if (err) check(data == '0, $sformatf("refused read %h returns zero", addr));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    bit err;
    apb_read(addr, data, err);
    check(!err && data == exp, $sformatf("%s: read %h = %h, expected %h", what, addr, data, exp));
  endtask

  // refusal sets cmd_reject and changes nothing
  task automatic expect_reject(input string what);
    logic [31:0] data;
    bit err;
    apb_read(A_EVENT, data, err);
    check(!err && (data & EV_CMD_REJECT) != 0, what);
    apb_write(A_EVENT, EV_CMD_REJECT, 1'b0);
  endtask

  function automatic cmb_capture_t random_capture();
    cmb_capture_t c;
    c.valid = 1'($urandom);
    c.macro = 5'($urandom);
    c.elem = 4'($urandom);
    c.opi = 2'($urandom);
    c.addr = 12'($urandom);
    c.expected = {9'($urandom), $urandom, $urandom};
    c.read = {9'($urandom), $urandom, $urandom};
    return c;
  endfunction

  function automatic logic [CHAIN_MAX-1:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic clear_events();
    apb_write(A_EVENT, EVENT_ALL, 1'b0);
  endtask

  // engine reset, released just after a clk edge
  task automatic engine_reset(input int cycles);
    rst_ni = 1'b0;
    clk_wait(cycles);
    #(clk_half / 2);
    rst_ni = 1'b1;
  endtask

  // reference tap controller, checking the pins at every rising tck
  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  function automatic tap_state_e tap_next(input tap_state_e state, input bit tms);
    case (state)
      TEST_LOGIC_RESET: return tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR: return tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR: return tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms ? UPDATE_IR : SHIFT_IR;
      default: return tms ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  endfunction

  tap_state_e tap_ref = TEST_LOGIC_RESET;
  logic [3:0] ir_ref = IR_IDCODE;
  logic [3:0] ir_shift_ref = '0;
  logic [31:0] idcode_ref = '0;
  logic bypass_ref = 1'b0;
  bit arc_seen[16][2];

  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tap_ref = TEST_LOGIC_RESET;
      ir_ref  = IR_IDCODE;
    end else begin
      check(tdo_oe_o == (tap_ref == SHIFT_DR || tap_ref == SHIFT_IR), $sformatf(
            "tdo enable in %s", tap_ref.name()));
      if (tap_ref == SHIFT_IR) check(tdo_o == ir_shift_ref[0], "tdo in shift-ir");
      if (tap_ref == SHIFT_DR && ir_ref != IR_IJTAG) begin
        check(tdo_o == ((ir_ref == IR_IDCODE) ? idcode_ref[0] : bypass_ref), $sformatf(
              "tdo in shift-dr, instruction %b", ir_ref));
      end
      arc_seen[tap_ref][tms_i] = 1'b1;

      case (tap_ref)
        TEST_LOGIC_RESET: ir_ref = IR_IDCODE;
        CAPTURE_IR: ir_shift_ref = 4'b0101;
        SHIFT_IR: ir_shift_ref = {tdi_i, ir_shift_ref[3:1]};
        UPDATE_IR: ir_ref = ir_shift_ref;
        CAPTURE_DR: begin
          idcode_ref = CFG.idcode;
          bypass_ref = 1'b0;
        end
        SHIFT_DR: begin
          idcode_ref = {tdi_i, idcode_ref[31:1]};
          bypass_ref = tdi_i;
        end
        default: ;
      endcase
      tap_ref = tap_next(tap_ref, tms_i);
    end
  end

  // tap master
  bit open_s;
  bit open_a;
  bit open_d;

  task automatic tck_step(input bit tms, input bit tdi, output bit tdo);
    @(negedge tck_i);
    tms_i = tms;
    tdi_i = tdi;
    @(posedge tck_i);
    tdo = tdo_o;
  endtask

  task automatic tms_seq(input bit tms);
    bit unused;
    tck_step(tms, 1'b0, unused);
  endtask

  task automatic tap_reset_tms();
    repeat (5) tms_seq(1'b1);
    tms_seq(1'b0);
    open_s = 0;
    open_a = 0;
    open_d = 0;
  endtask

  // pause_scans sends every scan once through Pause at a random bit, the last
  // bit included, for pause_cycles cycles
  bit pause_scans = 1'b0;
  int pause_cycles = 3;

  // from Exit1, back to Shift or, after the last bit, on to Exit2
  task automatic pause_hold(input bit last);
    tms_seq(1'b0);
    repeat (pause_cycles) begin
      tms_seq(1'b0);
      check(!tdo_oe_o, "tdo disabled in pause");
    end
    tms_seq(1'b1);
    if (!last) tms_seq(1'b0);
  endtask

  task automatic ir_scan(input logic [3:0] ir, output logic [3:0] cap);
    bit tdo;
    int pause_at;
    pause_at = pause_scans ? int'($urandom % 4) : -1;
    tms_seq(1'b1);
    tms_seq(1'b1);
    tms_seq(1'b0);
    tms_seq(1'b0);
    for (int i = 0; i < 4; i++) begin
      tck_step(i == 3 || i == pause_at, ir[i], tdo);
      cap[i] = tdo;
      if (i == pause_at) pause_hold(i == 3);
    end
    tms_seq(1'b1);
    tms_seq(1'b0);
  endtask

  // ends on the rising edge that leaves update-dr
  task automatic dr_scan(input logic [CHAIN_MAX-1:0] din, input int len,
                         output logic [CHAIN_MAX-1:0] dout);
    bit tdo;
    bit oe_seen;
    int pause_at;
    pause_at = pause_scans ? int'($urandom % len) : -1;
    dout = '0;
    oe_seen = 1'b1;
    tms_seq(1'b1);
    tms_seq(1'b0);
    tms_seq(1'b0);
    for (int i = 0; i < len; i++) begin
      tck_step(i == len - 1 || i == pause_at, din[i], tdo);
      dout[i] = tdo;
      oe_seen &= tdo_oe_o;
      if (i == pause_at) pause_hold(i == len - 1);
    end
    check(oe_seen, "tdo enabled in shift-dr");
    tms_seq(1'b1);
    check(!tdo_oe_o, "tdo disabled out of shift");
    tms_seq(1'b0);
  endtask

  function automatic int chain_len(bit s, bit a, bit d);
    return 3 + (s ? STATUS_W : 0) + (a ? 44 : 0) + (d ? DIAG_W : 0);
  endfunction

  task automatic ijtag_scan(input bit new_s, input bit new_a, input bit new_d,
                            input logic [43:0] acc_in, input logic [DIAG_W-1:0] diag_in,
                            output logic [STATUS_W-1:0] st, output logic [43:0] acc,
                            output logic [DIAG_W-1:0] dg);
    logic [CHAIN_MAX-1:0] din;
    logic [CHAIN_MAX-1:0] dout;
    int p;
    int len;
    din = '0;
    st = '0;
    acc = '0;
    dg = '0;
    len = chain_len(open_s, open_a, open_d);
    p = 0;
    din[p] = new_s;
    p = p + 1 + (open_s ? STATUS_W : 0);
    din[p] = new_a;
    p = p + 1;
    if (open_a) begin
      for (int i = 0; i < 44; i++) din[p+i] = acc_in[i];
      p = p + 44;
    end
    din[p] = new_d;
    p = p + 1;
    if (open_d) for (int i = 0; i < DIAG_W; i++) din[p+i] = diag_in[i];
    dr_scan(din, len, dout);
    p = 0;
    check(dout[p] == open_s, "sib status captures its state");
    p = p + 1;
    if (open_s) begin
      for (int i = 0; i < STATUS_W; i++) st[i] = dout[p+i];
      p = p + STATUS_W;
    end
    check(dout[p] == open_a, "sib access captures its state");
    p = p + 1;
    if (open_a) begin
      for (int i = 0; i < 44; i++) acc[i] = dout[p+i];
      p = p + 44;
    end
    check(dout[p] == open_d, "sib diag captures its state");
    p = p + 1;
    if (open_d) for (int i = 0; i < DIAG_W; i++) dg[i] = dout[p+i];
    open_s = new_s;
    open_a = new_a;
    open_d = new_d;
  endtask

  task automatic tap_setup();
    logic [3:0] cap;
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [DIAG_W-1:0] dg;
    tap_reset_tms();
    ir_scan(IR_IJTAG, cap);
    check(cap == 4'b0101, "capture-ir value");
    ijtag_scan(1'b1, 1'b1, 1'b0, '0, '0, st, acc, dg);
  endtask

  task automatic tap_launch(input bit write, input logic [11:0] addr, input logic [31:0] data);
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [DIAG_W-1:0] dg;
    ijtag_scan(open_s, 1'b1, open_d, {data, addr[11:2], write, 1'b1}, '0, st, acc, dg);
  endtask

  task automatic tap_poll(output logic [STATUS_W-1:0] st, output logic [43:0] acc);
    logic [DIAG_W-1:0] dg;
    ijtag_scan(open_s, 1'b1, open_d, '0, '0, st, acc, dg);
  endtask

  task automatic tap_wait(output bit err, output logic [31:0] rdata, output logic [9:0] addr);
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    int polls;
    polls = 0;
    do begin
      tap_poll(st, acc);
      polls++;
    end while (acc[0] && polls < 200);
    check(!acc[0], "busy clears");
    err   = acc[1];
    addr  = acc[11:2];
    rdata = acc[43:12];
  endtask

  task automatic tap_write(input logic [11:0] addr, input logic [31:0] data, input bit exp_err);
    bit err;
    logic [31:0] rdata;
    logic [9:0] last;
    tap_launch(1'b1, addr, data);
    tap_wait(err, rdata, last);
    check(err == exp_err, $sformatf("tap write %h error %0d, expected %0d", addr, err, exp_err));
    check(last == addr[11:2], "last launched address");
  endtask

  task automatic tap_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    logic [9:0] last;
    tap_launch(1'b0, addr, 32'($urandom));
    tap_wait(err, data, last);
    check(last == addr[11:2], "last launched address");
  endtask

  task automatic tap_status(output logic [STATUS_W-1:0] st);
    logic [43:0] acc;
    logic [DIAG_W-1:0] dg;
    if (!open_s) ijtag_scan(1'b1, open_a, open_d, '0, '0, st, acc, dg);
    ijtag_scan(1'b1, open_a, open_d, '0, '0, st, acc, dg);
  endtask

  // tests
  task automatic test_reset_values();
    apb_expect(A_ID, ID_VALUE, "id");
    apb_expect(A_ID | 12'h3, ID_VALUE, "address bits 1:0 ignored");
    apb_expect(A_CTRL, 0, "ctrl reset");
    apb_expect(A_RUN_CFG, 0, "run_cfg reset");
    apb_expect(A_EVENT, 0, "event reset");
    apb_expect(A_IRQ_EN, 0, "irq_en reset");
    apb_expect(A_MASK, 0, "mask reset");
    apb_expect(A_SKIP, 0, "skip reset");
    apb_expect(A_ADDR_LO, 0, "addr_lo reset");
    apb_expect(A_ADDR_HI, 32'hFFF, "addr_hi reset");
    apb_expect(A_CMP_MASK0, 0, "cmp_mask0 reset");
    apb_expect(A_CMP_MASK1, 0, "cmp_mask1 reset");
    apb_expect(A_CMP_MASK2, 0, "cmp_mask2 reset");
    apb_expect(A_PROTO_ERR, 0, "proto_err reset");
    apb_expect(A_QSC_TIMEOUT, 1024, "qsc_timeout reset");
    apb_expect(A_SLICE_PERIOD, 0, "slice_period reset");
    apb_expect(A_ECC_THRESH, 16, "ecc_thresh reset");
    apb_expect(A_DROPPED, 0, "dropped with no macro dropped");
    check(sw.qsc_timeout == 16'd1024 && sw.slice_period == '0 && sw.ecc_thresh == 8'd16,
          "run-time settings at reset");
    check(!sw.slice_period_we && !sw.repair_we, "no write pulses after reset");
    check(!irq, "irq low after reset");
  endtask

  task automatic test_budget_strap();
    int values[6] = '{0, 1, 5, 8, 9, 15};
    for (int i = 0; i < 6; i++) begin
      post_budget = 4'(values[i]);
      engine_reset(3);
      apb_expect(A_BUDGET, (values[i] == 0 || values[i] > MAX_ACTIVE) ? MAX_ACTIVE : values[i],
                 $sformatf("budget from strap %0d", values[i]));
    end
    post_budget = 4'd3;
    engine_reset(2);
    for (int b = 0; b < 16; b++) begin
      logic [31:0] old_value;
      bit err;
      apb_read(A_BUDGET, old_value, err);
      apb_write(A_BUDGET, 32'hFFFF_FFF0 | b, b == 0 || b > MAX_ACTIVE);
      if (b == 0 || b > MAX_ACTIVE) begin
        apb_expect(A_BUDGET, old_value, "refused budget unchanged");
        expect_reject("budget refusal raises cmd_reject");
      end else begin
        apb_expect(A_BUDGET, b, "budget written");
      end
    end
  endtask

  task automatic test_rw_registers();
    int unsigned slice_writes;
    logic [11:0] addrs[12] = '{
        A_QSC_TIMEOUT,
        A_SLICE_PERIOD,
        A_ECC_THRESH,
        A_RUN_CFG,
        A_IRQ_EN,
        A_SKIP,
        A_ADDR_LO,
        A_ADDR_HI,
        A_CMP_MASK0,
        A_CMP_MASK1,
        A_CMP_MASK2,
        A_MASK
    };
    logic [31:0] masks[12] = '{
        32'hFFFF,
        32'hFF_FFFF,
        32'hFF,
        32'h7,
        EVENT_ALL,
        32'hFFFF,
        32'hFFF,
        32'hFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h1FF,
        32'hFF_FFFF
    };
    slice_writes = slice_we_count;
    for (int r = 0; r < 12; r++) begin
      for (int k = 0; k < 4; k++) begin
        logic [31:0] value;
        value = $urandom;
        if (addrs[r] == A_MASK) value = value & 32'hFF00_0F0F;
        apb_write(addrs[r], value, 1'b0);
        apb_expect(addrs[r], value & masks[r], "rw readback");
      end
    end
    check(slice_we_count == slice_writes + 4, "one slice_period pulse per write");

    // the settings reach the units in the cycle after the write, and every accepted
    // SLICE_PERIOD write pulses, the same value included
    apb_write(A_QSC_TIMEOUT, 32'h0001_0005, 1'b0);
    check(sw.qsc_timeout == 16'd5, "qsc_timeout output");
    apb_write(A_ECC_THRESH, 32'h0000_0103, 1'b0);
    check(sw.ecc_thresh == 8'd3, "ecc_thresh output");
    slice_writes = slice_we_count;
    for (int k = 0; k < 3; k++) begin
      apb_write(A_SLICE_PERIOD, 32'h0123_4567, 1'b0);
      check(sw.slice_period == 24'h23_4567, "slice_period output");
    end
    clk_wait(2);
    check(slice_we_count == slice_writes + 3, "slice_period pulse on an unchanged value");
    begin
      logic [31:0] data;
      bit err;
      apb_xfer(1'b1, A_SLICE_PERIOD, 32'h0000_0010, 4'h7, data, err);
      check(err, "slice_period partial strobe refused");
      expect_reject("slice_period partial strobe");
    end
    clk_wait(2);
    check(slice_we_count == slice_writes + 3, "no slice_period pulse for a refused write");
    apb_expect(A_SLICE_PERIOD, 32'h23_4567, "refused slice_period write changes nothing");
    apb_write(A_QSC_TIMEOUT, 1024, 1'b0);
    apb_write(A_SLICE_PERIOD, 0, 1'b0);
    apb_write(A_ECC_THRESH, 16, 1'b0);
    apb_write(A_CTRL, 32'hFFFF_FFF8, 1'b0);
    apb_expect(A_CTRL, 32'h8, "lock set");
    check(sw.lock, "lock output");
    apb_write(A_CTRL, 32'h0, 1'b0);
    apb_expect(A_CTRL, 32'h0, "lock clear");
    apb_write(A_MASK, 0, 1'b0);
    apb_write(A_ADDR_LO, 0, 1'b0);
    apb_write(A_ADDR_HI, 32'hFFF, 1'b0);
    apb_write(A_RUN_CFG, 0, 1'b0);
  endtask

  task automatic test_refusals();
    logic [11:0] ro[17] = '{
        A_ID,
        A_STATUS,
        A_RUN_FAILS,
        A_CAP_INFO,
        A_CAP_EXP0,
        A_MACRO_FAIL,
        A_FUSE_ERR,
        A_FAIL_CNT0 + 12'h5C,
        A_ANA0 + 12'h5C,
        A_PROPOSAL0 + 12'h5C,
        A_TT_STATUS,
        A_TT_COUNT0 + 12'h3C,
        A_DROPPED,
        A_ECC_CNT0,
        A_ECC_CNT0 + 12'h5C,
        A_ORIGIN0,
        A_ORIGIN0 + 12'h5C
    };
    logic [11:0] unmapped[18] = '{
        12'h3B0,
        12'h3FC,
        12'h460,
        12'h47C,
        12'h4E0,
        12'h064,
        12'h07C,
        12'h0C0,
        12'h0FC,
        12'h160,
        12'h17C,
        12'h1E0,
        12'h260,
        12'h2E0,
        12'h310,
        12'h33C,
        12'h390,
        12'hFFC
    };
    logic [31:0] data;
    bit err;
    clear_events();
    foreach (ro[i]) begin
      apb_write(ro[i], 32'hFFFF_FFFF, 1'b1);
      expect_reject("read-only write");
    end
    apb_write(A_REPAIR0 + 12'h5C, 32'h1, 1'b1);
    expect_reject("repair write");
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, err);
      check(err, $sformatf("unmapped read %h refused", unmapped[i]));
      expect_reject("unmapped read");
      apb_write(unmapped[i], 32'h1, 1'b1);
      expect_reject("unmapped write");
    end

    // byte strobes
    apb_write(A_SKIP, 32'h1234, 1'b0);
    for (int s = 0; s < 15; s++) begin
      apb_xfer(1'b1, A_SKIP, 32'hABCD, 4'(s), data, err);
      check(err, "partial strobe refused");
      expect_reject("partial strobe");
    end
    apb_expect(A_SKIP, 32'h1234, "partial strobe changes nothing");

    // mask population
    apb_write(A_MASK, 32'h0000_01FF, 1'b1);
    expect_reject("nine macros refused");
    apb_write(A_MASK, 32'h00F0_000F, 1'b0);
    apb_expect(A_MASK, 32'h00F0_000F, "eight macros accepted");
    apb_write(A_MASK, 32'h0F00_00FF, 1'b0);
    apb_expect(A_MASK, 32'h0000_00FF, "reserved mask bits ignored");
    apb_write(A_MASK, 32'h0000_0000, 1'b0);

    // prog old_value the fuse load and post are done
    t_mem_ready = 1'b0;
    t_wait_release = 1'b0;
    apb_write(A_PROG0, 32'h155, 1'b1);
    expect_reject("prog old_value post done");
    t_wait_release = 1'b1;
    t_post_busy = 1'b1;
    apb_write(A_PROG0, 32'h155, 1'b1);
    expect_reject("prog while post busy");
    t_post_busy = 1'b0;
    apb_expect(A_EVENT, 0, "no stray events");
  endtask

  task automatic test_prog();
    logic [13:0] words[16];
    t_wait_release = 1'b1;
    for (int i = 0; i < 16; i++) begin
      words[i] = 14'($urandom);
      apb_write(A_PROG0 + 12'(4 * i), 32'hFFFF_C000 | 32'(words[i]), 1'b0);
    end
    for (int i = 0; i < 16; i++) apb_expect(A_PROG0 + 12'(4 * i), 32'(words[i]), "prog readback");
    t_wait_release = 1'b0;
    t_mem_ready = 1'b1;
    apb_write(A_PROG0 + 12'h3C, 32'h2001, 1'b0);
    apb_expect(A_PROG0 + 12'h3C, 32'h2001, "prog after mem_ready");
  endtask

  task automatic test_hw_reads();
    logic [31:0] exp;
    t_capture = random_capture();
    t_run_fails = 16'($urandom);
    t_macro_fail = $urandom;
    t_fuse_err = $urandom;
    for (int i = 0; i < MAX_MACROS; i++) begin
      t_fail_cnt[i] = 8'($urandom);
      t_remap[i] = $urandom;
    end
    clk_wait(2);
    apb_expect(A_RUN_FAILS, 32'(t_run_fails), "run_fails");
    exp = {
      t_capture.valid, 7'b0, t_capture.addr, 1'b0, t_capture.opi, t_capture.elem, t_capture.macro
    };
    apb_expect(A_CAP_INFO, exp, "cap_info");
    for (int w = 0; w < 3; w++) begin
      apb_expect(A_CAP_EXP0 + 12'(4 * w),
                 (w == 2) ? 32'(t_capture.expected[72:64]) : t_capture.expected[32*w+:32],
                 "cap_exp");
      apb_expect(A_CAP_READ0 + 12'(4 * w),
                 (w == 2) ? 32'(t_capture.read[72:64]) : t_capture.read[32*w+:32], "cap_read");
    end
    apb_expect(A_MACRO_FAIL, t_macro_fail & 32'hFF_FFFF, "macro_fail");
    apb_expect(A_FUSE_ERR, t_fuse_err & 32'hFF_FFFF, "fuse_err");
    for (int i = 0; i < NUM_MACROS; i++) begin
      apb_expect(A_FAIL_CNT0 + 12'(4 * i), 32'(t_fail_cnt[i]), "fail_cnt");
      apb_expect(A_REPAIR0 + 12'(4 * i), t_remap[i], "repair");
    end

    // repair origin, ecc counts and dropped macros
    t_dropped = $urandom;
    for (int i = 0; i < MAX_MACROS; i++) begin
      t_ecc_cnt[i] = 8'($urandom);
      t_origin[i]  = 5'($urandom);
    end
    clk_wait(2);
    apb_expect(A_DROPPED, t_dropped & 32'hFF_FFFF, "dropped");
    for (int i = 0; i < NUM_MACROS; i++) begin
      apb_expect(A_ECC_CNT0 + 12'(4 * i), 32'(t_ecc_cnt[i]), "ecc_cnt");
      exp = '0;
      exp[0] = t_origin[i].row0_field;
      exp[1] = t_origin[i].row1_field;
      exp[2] = t_origin[i].col_field;
      exp[4] = t_origin[i].pending;
      exp[5] = t_origin[i].unrepairable;
      apb_expect(A_ORIGIN0 + 12'(4 * i), exp, "origin");
    end
    t_dropped = '0;
    for (int k = 0; k < 8; k++) begin
      {t_post_busy, t_fuse_busy, t_mem_ready, t_post_fail, t_run_stopped, t_wait_release} =
          6'($urandom);
      t_capture.valid = 1'($urandom);
      clk_wait(1);
      exp = {
        22'b0,
        t_wait_release,
        t_capture.valid,
        t_fuse_busy,
        t_post_fail,
        1'b0,
        t_run_stopped,
        m_run_fail,
        t_mem_ready,
        t_post_busy | t_fuse_busy,
        1'b0
      };
      apb_expect(A_STATUS, exp, "status");
    end
    {t_post_busy, t_fuse_busy, t_mem_ready, t_post_fail, t_run_stopped, t_wait_release} = '0;
    t_capture.valid = 1'b0;
  endtask

  task automatic test_tt_ana();
    logic [31:0] data;
    bit err;
    apb_expect(A_TT_CTRL, 0, "tt_ctrl reset");
    apb_expect(A_TT_LO, 0, "tt_lo reset");
    apb_expect(A_TT_HI, 2047, "tt_hi reset");
    apb_write(A_TT_CTRL, 32'hFFFF_EFFF, 1'b0);
    apb_expect(A_TT_CTRL, 32'h1F1, "tt_ctrl readback");
    check(target_go_count == 0, "target_go not pulsed without its bit");
    apb_write(A_TT_CTRL, 32'h1050, 1'b0);
    clk_wait(2);
    check(target_go_count == 1, "target_go pulsed once");
    apb_expect(A_TT_CTRL, 32'h050, "target_go reads zero");
    check(!sw.tt_sweep && sw.tt_target == 5, "tt outputs");
    apb_write(A_TT_CTRL, 0, 1'b0);
    // bit 11 is reserved, so 2048 writes a last word of 0
    apb_write(A_TT_HI, 2048, 1'b0);
    apb_expect(A_TT_HI, 0, "tt_hi reserved bit ignored");
    apb_write(A_TT_HI, 100, 1'b0);
    apb_write(A_TT_LO, 101, 1'b1);
    expect_reject("tt_lo above tt_hi");
    apb_write(A_TT_LO, 100, 1'b0);
    apb_write(A_TT_HI, 99, 1'b1);
    expect_reject("tt_hi below tt_lo");
    apb_expect(A_TT_LO, 100, "tt_lo kept");
    apb_expect(A_TT_HI, 100, "tt_hi kept");
    check(sw.tt_lo == 100 && sw.tt_hi == 100, "tt range outputs");
    apb_write(A_TT_LO, 0, 1'b0);
    apb_write(A_TT_HI, 2047, 1'b0);

    t_tt_active = 1'b1;
    t_tt_macro  = 5'($urandom);
    t_tt_word   = 11'($urandom);
    for (int i = 0; i < MAX_MACROS; i++) begin
      t_ana[i] = 5'($urandom);
      t_proposal[i] = $urandom;
    end
    for (int i = 0; i < MAX_HIST; i++) begin
      t_tt_passes[i] = 16'($urandom);
      t_tt_skips[i]  = 8'($urandom);
      t_tt_fails[i]  = 8'($urandom);
    end
    clk_wait(2);
    apb_expect(A_TT_STATUS, {5'b0, t_tt_word, 7'b0, t_tt_macro, 3'b0, t_tt_active}, "tt_status");
    for (int i = 0; i < NUM_MACROS; i++) begin
      apb_expect(A_ANA0 + 12'(4 * i), 32'(t_ana[i]), "ana");
      apb_expect(A_PROPOSAL0 + 12'(4 * i), t_proposal[i], "proposal");
    end
    for (int i = 0; i < NUM_HIST; i++) begin
      apb_expect(A_TT_COUNT0 + 12'(4 * i), {t_tt_fails[i], t_tt_skips[i], t_tt_passes[i]},
                 "tt_count");
    end
    t_tt_active = 1'b0;

    clear_events();
    req_tt_fail++;
    clk_wait(3);
    apb_expect(A_EVENT, 32'h80, "tt_fail event");
    req_tt_pass++;
    clk_wait(3);
    apb_expect(A_EVENT, 32'h180, "tt_pass event");
    apb_write(A_IRQ_EN, 32'h100, 1'b0);
    clk_wait(1);
    check(irq, "irq from tt_pass");
    clear_events();
    apb_write(A_IRQ_EN, 0, 1'b0);
    apb_read(A_EVENT, data, err);
    check(!err && data == 0, "events cleared");
  endtask

  task automatic test_events();
    logic [31:0] ev_bits[3] = '{EV_REPAIR, EV_ECC, EV_QSC_TIMEOUT};
    clear_events();
    apb_write(A_IRQ_EN, 0, 1'b0);
    req_post_done++;
    clk_wait(3);
    apb_expect(A_EVENT, 32'h4, "post_done event");
    check(!irq, "irq masked");
    apb_write(A_IRQ_EN, 32'h4, 1'b0);
    clk_wait(1);
    check(irq, "irq raised");
    t_post_fail = 1'b1;
    req_post_done++;
    clk_wait(3);
    apb_expect(A_EVENT, 32'hC, "post_fail event");
    apb_write(A_EVENT, 32'h4, 1'b0);
    apb_expect(A_EVENT, 32'h8, "w1c clears one bit");
    check(!irq, "irq follows enables");
    t_post_fail = 1'b0;
    req_fuse_err++;
    clk_wait(3);
    apb_expect(A_EVENT, 32'h48, "fuse_err event");
    t_proto_bits = 32'h0080_0011;
    req_proto++;
    clk_wait(3);
    apb_expect(A_EVENT, 32'h68, "proto_err event");
    apb_expect(A_PROTO_ERR, 32'h0080_0011, "proto_err bits");
    t_proto_bits = 32'h0000_0100;
    req_proto++;
    clk_wait(3);
    apb_write(A_PROTO_ERR, 32'h0000_0010, 1'b0);
    apb_expect(A_PROTO_ERR, 32'h0080_0101, "proto_err w1c");
    apb_write(A_PROTO_ERR, 32'hFFFF_FFFF, 1'b0);
    apb_expect(A_PROTO_ERR, 0, "proto_err cleared");
    apb_write(A_IRQ_EN, EVENT_ALL, 1'b0);
    clk_wait(1);
    check(irq, "irq with all enabled");
    clear_events();
    clk_wait(1);
    check(!irq, "irq clears with events");
    apb_write(A_IRQ_EN, 0, 1'b0);

    // repair, ecc and quiesce time-out events, each with its own enable
    req_repair++;
    clk_wait(3);
    apb_expect(A_EVENT, EV_REPAIR, "repair event");
    req_ecc++;
    clk_wait(3);
    apb_expect(A_EVENT, EV_REPAIR | EV_ECC, "ecc event");
    req_qsc_timeout++;
    clk_wait(3);
    apb_expect(A_EVENT, EV_REPAIR | EV_ECC | EV_QSC_TIMEOUT, "qsc_timeout event");
    check(!irq, "new events masked");
    foreach (ev_bits[i]) begin
      apb_write(A_IRQ_EN, ev_bits[i], 1'b0);
      apb_expect(A_IRQ_EN, ev_bits[i], "irq_en bit");
      clk_wait(1);
      check(irq, $sformatf("irq from event %h", ev_bits[i]));
      apb_write(A_EVENT, ev_bits[i], 1'b0);
      clk_wait(1);
      check(!irq, $sformatf("irq cleared with event %h", ev_bits[i]));
    end
    apb_expect(A_EVENT, 0, "new events cleared one by one");
    apb_write(A_IRQ_EN, 0, 1'b0);
  endtask

  function automatic logic [31:0] clean_repair(logic [31:0] word);
    if (!word[31]) word[30:20] = '0;
    if (!word[19]) word[18:8] = '0;
    if (!word[7]) word[6:0] = '0;
    return word;
  endfunction

  // the fuse load's entry rules, from the macro table
  function automatic bit repair_ok(int m, logic [31:0] word);
    int depth;
    int width;
    depth = (m < 16) ? 2048 : (m < 20) ? 1024 : 512;
    width = (m < 16) ? 72 : (m < 20) ? 64 : 36;
    if (word[31] && int'(word[30:20]) >= depth) return 1'b0;
    if (word[19] && int'(word[18:8]) >= depth) return 1'b0;
    if (word[31] && word[19] && word[30:20] == word[18:8]) return 1'b0;
    if (word[7] && int'(word[6:0]) > width) return 1'b0;
    return 1'b1;
  endfunction

  task automatic repair_write(input int m, input logic [31:0] word, input bit exp_ok,
                              input string what);
    int unsigned old_count;
    logic [31:0] old_value;
    bit err;
    apb_read(A_REPAIR0 + 12'(4 * m), old_value, err);
    old_count = repair_we_count;
    apb_write(A_REPAIR0 + 12'(4 * m), word, !exp_ok);
    clk_wait(2);
    if (exp_ok) begin
      check(repair_we_count == old_count + 1, {what, ": one repair write"});
      check(int'(last_repair_idx) == m && last_repair_wdata == clean_repair(word), $sformatf(
            "%s: repair write %0d %h, expected %0d %h", what, last_repair_idx, last_repair_wdata,
            m, clean_repair(word)));
      apb_expect(A_REPAIR0 + 12'(4 * m), clean_repair(word), {what, ": readback"});
    end else begin
      check(repair_we_count == old_count, {what, ": no repair write"});
      expect_reject(what);
      apb_expect(A_REPAIR0 + 12'(4 * m), old_value, {what, ": unchanged"});
    end
  endtask

  task automatic drv_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    drv_req.valid <= 1'b1;
    drv_req.write <= 1'b0;
    drv_req.addr  <= addr;
    drv_req.wdata <= $urandom;
    forever begin
      @(posedge clk_i);
      if (regs_ack) break;
    end
    err  = regs_rsp.err;
    data = regs_rsp.rdata;
    drv_req.valid <= 1'b0;
  endtask

  task automatic test_repair_writes();
    int m;
    int depth;
    int width;
    logic [31:0] word;
    logic [31:0] data;
    bit err;
    bit apb_err;
    int unsigned old_count;
    for (int i = 0; i < MAX_MACROS; i++) t_remap[i] = '0;
    clear_events();

    // refused outside WAIT_RELEASE and while a repair is carried out
    t_wait_release = 1'b0;
    t_mem_ready = 1'b1;
    repair_write(3, 32'h8010_0000, 1'b0, "repair write after the release");
    t_mem_ready = 1'b0;
    repair_write(3, 32'h8010_0000, 1'b0, "repair write before the fuse load ends");
    t_wait_release = 1'b1;
    t_repair_busy = 1'b1;
    repair_write(3, 32'h8010_0000, 1'b0, "repair write while a repair runs");
    t_repair_busy = 1'b0;
    repair_write(3, 32'h8010_0000, 1'b1, "repair write while waiting");

    // refused while a software run is active, and before it shows busy
    apb_write(A_MASK, 32'h1, 1'b0);
    apb_write(A_ADDR_LO, 0, 1'b0);
    apb_write(A_ADDR_HI, 32'hFFF, 1'b0);
    run_len = 200;
    start_expect(1'b1, "start before a repair write");
    repair_write(3, 32'h8020_0000, 1'b0, "repair write while a software run is active");
    wait_run_done();
    repair_write(3, 32'h8020_0000, 1'b1, "repair write after the run");
    clear_events();
    use_drv = 1'b1;
    word = 32'h8030_0000;
    old_count = repair_we_count;
    @(posedge clk_i);
    fork
      begin
        @(posedge clk_i);
        drv_start(A_REPAIR0 + 12'hC, word, err);
      end
      begin
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= 1'b1;
        paddr <= A_CTRL;
        pwdata <= 32'h1;
        pstrb <= 4'hF;
        @(posedge clk_i);
        penable <= 1'b1;
        forever begin
          @(posedge clk_i);
          if (pready) break;
        end
        apb_err = pslverr;
        psel <= 1'b0;
        penable <= 1'b0;
      end
    join
    use_drv = 1'b0;
    check(!apb_err && err, "bridge repair write in the cycle after an apb start refused");
    check(repair_we_count == old_count, "no repair write after a start");
    wait_run_done();
    expect_reject("repair write after a start");
    apb_expect(A_REPAIR0 + 12'hC, 32'h8020_0000, "repair word kept after a start");
    clear_events();
    apb_write(A_MASK, 0, 1'b0);
    run_len = 40;

    // field limits of each class
    for (int c = 0; c < 3; c++) begin
      m = (c == 0) ? 5 : (c == 1) ? 17 : 22;
      depth = (c == 0) ? 2048 : (c == 1) ? 1024 : 512;
      width = (c == 0) ? 72 : (c == 1) ? 64 : 36;
      repair_write(m, {1'b1, 11'(depth - 1), 1'b1, 11'(depth - 2), 1'b1, 7'(width)}, 1'b1,
                   "largest entries");
      if (depth < 2048) begin
        repair_write(m, {1'b1, 11'(depth), 1'b0, 11'd0, 1'b0, 7'd0}, 1'b0, "row 0 at the depth");
        repair_write(m, {1'b0, 11'd0, 1'b1, 11'(depth), 1'b0, 7'd0}, 1'b0, "row 1 at the depth");
      end
      repair_write(m, {1'b0, 11'd0, 1'b0, 11'd0, 1'b1, 7'(width + 1)}, 1'b0, "column above W");
      repair_write(m, {1'b1, 11'd7, 1'b1, 11'd7, 1'b0, 7'd0}, 1'b0, "equal rows");
      repair_write(m, {1'b0, 11'd7, 1'b1, 11'd7, 1'b0, 7'd0}, 1'b1, "equal row of an invalid entry"
                   );
      repair_write(m, {1'b0, 11'h7FF, 1'b0, 11'h7FF, 1'b0, 7'h7F}, 1'b1, "invalid entries");
    end

    // random words against the rules
    for (int k = 0; k < 200; k++) begin
      m = $urandom_range(0, NUM_MACROS - 1);
      word = $urandom;
      if ($urandom_range(0, 1) == 1) word[30:29] = 2'b00;
      if ($urandom_range(0, 1) == 1) word[18:17] = 2'b00;
      if ($urandom_range(0, 3) == 0) word[18:8] = word[30:20];
      if ($urandom_range(0, 1) == 1) word[6] = 1'b0;
      repair_write(m, word, repair_ok(m, word), $sformatf("random repair word %h", word));
    end

    // a bridge read in the cycle after an apb write sees the written word
    use_drv = 1'b1;
    word = 32'h8028_1C85;
    @(posedge clk_i);
    fork
      begin
        @(posedge clk_i);
        drv_read(A_REPAIR0 + 12'h8, data, err);
      end
      begin
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= 1'b1;
        paddr <= A_REPAIR0 + 12'h8;
        pwdata <= word;
        pstrb <= 4'hF;
        @(posedge clk_i);
        penable <= 1'b1;
        forever begin
          @(posedge clk_i);
          if (pready) break;
        end
        apb_err = pslverr;
        psel <= 1'b0;
        penable <= 1'b0;
      end
    join
    use_drv = 1'b0;
    check(!apb_err && !err && data == word, $sformatf(
          "read after write: %h, expected %h", data, word));

    t_wait_release = 1'b0;
    for (int i = 0; i < MAX_MACROS; i++) t_remap[i] = '0;
    clear_events();
  endtask

  task automatic start_expect(input bit accepted, input string what);
    int unsigned old_value;
    old_value = start_count;
    apb_write(A_CTRL, 32'h1, !accepted);
    clk_wait(2);
    check(start_count == old_value + (accepted ? 1 : 0), what);
    if (!accepted) expect_reject(what);
  endtask

  task automatic wait_run_done();
    int n;
    n = 0;
    while (m_run_busy && n < 10000) begin
      clk_wait(1);
      n++;
    end
    clk_wait(2);
  endtask

  task automatic test_start_rules();
    logic [31:0] data;
    bit err;
    clear_events();
    t_mem_ready = 1'b1;
    apb_write(A_MASK, 0, 1'b0);
    start_expect(1'b0, "start with mask zero");

    // huffman only: 512 rows, 514 in physical space
    apb_write(A_MASK, 32'h0010_0000, 1'b0);
    apb_write(A_ADDR_HI, 32'hFFF, 1'b0);
    apb_write(A_ADDR_LO, 512, 1'b0);
    start_expect(1'b0, "addr_lo above huffman depth");
    apb_write(A_RUN_CFG, 32'h2, 1'b0);
    apb_write(A_ADDR_LO, 514, 1'b0);
    start_expect(1'b0, "addr_lo above physical depth");
    apb_write(A_ADDR_LO, 513, 1'b0);
    apb_write(A_SKIP, 32'h77, 1'b0);
    run_len = 30;
    start_expect(1'b1, "addr_lo at physical last row");
    check(
        last_run.addr_lo == 513 && last_run.addr_hi == 513 && last_run.phys &&
          last_run.software && last_run.mask == 32'h0010_0000 && last_run.skip == 16'h77 &&
          !last_run.builtin && !last_run.stop_on_fail,
        "run request fields");
    apb_expect(A_STATUS, 32'h5, "run busy right after start");
    wait_run_done();

    apb_write(A_RUN_CFG, 32'h5, 1'b0);
    apb_write(A_ADDR_HI, 100, 1'b0);
    apb_write(A_ADDR_LO, 101, 1'b0);
    start_expect(1'b0, "addr_lo above addr_hi");
    apb_write(A_ADDR_LO, 100, 1'b0);
    apb_write(A_MASK, 32'h0010_0001, 1'b0);
    t_start_ok = 1'b0;
    start_expect(1'b0, "start without start_ok");
    t_start_ok  = 1'b1;
    t_post_busy = 1'b1;
    start_expect(1'b0, "start while post busy");
    t_post_busy = 1'b0;
    t_fuse_busy = 1'b1;
    start_expect(1'b0, "start while fuse load");
    t_fuse_busy = 1'b0;

    // a refused ctrl write acts on none of its bits
    apb_write(A_MASK, 0, 1'b0);
    apb_write(A_CTRL, 32'hF, 1'b1);
    expect_reject("refused ctrl write");
    apb_expect(A_CTRL, 0, "refused ctrl keeps lock");
    apb_write(A_MASK, 32'h0000_8001, 1'b0);
    apb_write(A_ADDR_HI, 32'hFFF, 1'b0);
    apb_write(A_ADDR_LO, 2047, 1'b0);
    apb_write(A_RUN_CFG, 32'h0, 1'b0);

    // running: second start and configuration writes refused
    run_len = 400;
    run_fail_next = 1'b1;
    start_expect(1'b1, "start accepted");
    check(last_run.addr_hi == 2047, "effective last row of a history run");
    start_expect(1'b0, "second start refused");
    apb_write(A_RUN_CFG, 32'h1, 1'b1);
    expect_reject("run_cfg while running");
    apb_write(A_MASK, 32'h1, 1'b1);
    expect_reject("mask while running");
    apb_write(A_SKIP, 32'h1, 1'b1);
    expect_reject("skip while running");
    apb_write(A_ADDR_LO, 32'h1, 1'b1);
    expect_reject("addr_lo while running");
    apb_write(A_ADDR_HI, 32'h1, 1'b1);
    expect_reject("addr_hi while running");
    apb_write(A_CMP_MASK0, 32'h1, 1'b1);
    expect_reject("cmp_mask0 while running");
    apb_write(A_CMP_MASK1, 32'h1, 1'b1);
    expect_reject("cmp_mask1 while running");
    apb_write(A_CMP_MASK2, 32'h1, 1'b1);
    expect_reject("cmp_mask2 while running");
    apb_write(A_PROG0 + 12'h8, 32'h1, 1'b1);
    expect_reject("prog while running");
    apb_write(A_BUDGET, 32'h2, 1'b0);
    apb_write(A_CTRL, 32'h8, 1'b0);
    apb_expect(A_CTRL, 32'h8, "lock while running");
    apb_expect(A_RUN_CFG, 0, "run_cfg kept");
    apb_expect(A_SKIP, 32'h77, "skip kept");
    apb_write(A_CTRL, 32'h2, 1'b0);
    wait_run_done();
    apb_expect(A_STATUS, 32'h2C, "aborted run status");
    apb_expect(A_EVENT, 32'h3, "run_done and run_fail events");
    check(abort_count > 0, "abort pulsed");
    apb_write(A_CTRL, 32'h6, 1'b0);
    apb_expect(A_EVENT, 32'h3, "abort and release while idle raise no error");
    run_fail_next = 1'b0;
    start_expect(1'b1, "restart");
    wait_run_done();
    apb_expect(A_EVENT, 32'h3, "run_fail stays set until cleared");
    clear_events();
    apb_read(A_STATUS, data, err);
    check(!data[0], "run idle");
  endtask

  // both ports meet in one cycle
  task automatic drv_start(input logic [11:0] addr, input logic [31:0] data, output bit err);
    drv_req.valid <= 1'b1;
    drv_req.write <= 1'b1;
    drv_req.addr  <= addr;
    drv_req.wdata <= data;
    forever begin
      @(posedge clk_i);
      if (regs_ack) break;
    end
    err = regs_rsp.err;
    drv_req.valid <= 1'b0;
  endtask

  // drv_delay 0 puts the bridge request in the apb setup cycle, 1 in the first access cycle
  task automatic test_concurrent();
    bit drv_err;
    bit apb_err;
    int unsigned old_value;
    int drv_delay[3] = '{1, 2, 0};
    run_len = 60;
    clear_events();
    use_drv = 1'b1;
    for (int order = 0; order < 3; order++) begin
      old_value = start_count;
      @(posedge clk_i);
      fork
        begin
          repeat (drv_delay[order]) @(posedge clk_i);
          drv_start(A_CTRL, 32'h1, drv_err);
        end
        begin
          psel <= 1'b1;
          penable <= 1'b0;
          pwrite <= 1'b1;
          paddr <= A_CTRL;
          pwdata <= 32'h1;
          pstrb <= 4'hF;
          @(posedge clk_i);
          penable <= 1'b1;
          forever begin
            @(posedge clk_i);
            if (pready) break;
          end
          apb_err = pslverr;
          psel <= 1'b0;
          penable <= 1'b0;
        end
      join
      check(apb_err != drv_err, "exactly one of two meeting starts accepted");
      check(apb_err == (drv_delay[order] == 0), "the earlier start wins, apb when both meet");
      clk_wait(2);
      check(start_count == old_value + 1, "one run started");
      wait_run_done();
      expect_reject("second start raises cmd_reject");
      clear_events();
    end
    use_drv = 1'b0;
  endtask

  // a transfer held in reset is not answered; one whose setup phase is the
  // first cycle after the release is answered with one wait state
  task automatic test_first_cycle_apb();
    int waits;
    logic [31:0] value;
    value  = 32'($urandom) & 32'hFFFF;
    rst_ni = 1'b0;
    @(posedge clk_i);
    psel   <= 1'b1;
    pwrite <= 1'b1;
    paddr  <= A_SKIP;
    pwdata <= 32'h5555;
    pstrb  <= 4'hF;
    @(posedge clk_i);
    penable <= 1'b1;
    repeat (3) begin
      @(posedge clk_i);
      check(!pready, "no transfer accepted in reset");
    end
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk_i);
    #(clk_half / 2);
    rst_ni = 1'b1;
    psel   = 1'b1;
    pwdata = value;
    @(posedge clk_i);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if (pready) break;
      waits++;
    end
    check(waits == 1, "write in the first cycle after reset has one wait state");
    check(!pslverr, "first-cycle write accepted");
    psel <= 1'b0;
    penable <= 1'b0;
    apb_expect(A_SKIP, value, "first-cycle write took effect");
  endtask

  task automatic test_idcode_bypass();
    logic [CHAIN_MAX-1:0] dout;
    logic [CHAIN_MAX-1:0] din;
    logic [3:0] cap;
    logic [3:0] codes[5] = '{IR_BYPASS, 4'b0000, 4'b0010, 4'b1000, 4'b0110};
    din = random_bits();
    tap_reset_tms();
    dr_scan(din, 64, dout);
    check(dout[31:0] == CFG.idcode, "idcode after reset");
    check(dout[63:32] == din[31:0], "idcode register passes tdi");
    ir_scan(IR_IDCODE, cap);
    check(cap == 4'b0101, "capture-ir 0101");
    dr_scan(din, 32, dout);
    check(dout[31:0] == CFG.idcode, "idcode instruction");
    foreach (codes[i]) begin
      ir_scan(codes[i], cap);
      dr_scan(din, 40, dout);
      check(dout[0] == 1'b0 && dout[39:1] == din[38:0], $sformatf("bypass for %b", codes[i]));
    end
    repeat (5) tms_seq(1'b1);
    tms_seq(1'b0);
    dr_scan(din, 32, dout);
    check(dout[31:0] == CFG.idcode, "tms reset selects idcode");
  endtask

  task automatic test_sib();
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [DIAG_W-1:0] dg;
    logic [CHAIN_MAX-1:0] din;
    logic [CHAIN_MAX-1:0] dout;
    logic [3:0] cap;
    tap_reset_tms();
    ir_scan(IR_IJTAG, cap);
    for (int k = 0; k < 8; k++) ijtag_scan(k[0], k[1], k[2], '0, '0, st, acc, dg);
    ijtag_scan(1'b0, 1'b0, 1'b0, '0, '0, st, acc, dg);

    // chain length seen as the delay from tdi to tdo
    for (int k = 0; k < 8; k++) begin
      int len;
      int extra;
      int pos;
      bit tdo;
      ijtag_scan(k[0], k[1], k[2], '0, '0, st, acc, dg);
      ijtag_scan(k[0], k[1], k[2], '0, '0, st, acc, dg);
      len = chain_len(open_s, open_a, open_d);
      extra = 8;
      din = random_bits();
      pos = extra;
      din[pos] = open_s;
      pos = pos + 1 + (open_s ? STATUS_W : 0);
      din[pos] = open_a;
      if (open_a) din[pos+1] = 1'b0;
      pos = pos + 1 + (open_a ? 44 : 0);
      din[pos] = open_d;
      tms_seq(1'b1);
      tms_seq(1'b0);
      tms_seq(1'b0);
      for (int i = 0; i < len + extra; i++) begin
        tck_step(i == len + extra - 1, din[i], tdo);
        if (i >= len) check(tdo == din[i-len], $sformatf("chain length %0d", len));
      end
      tms_seq(1'b1);
      tms_seq(1'b0);
    end

    // test-logic-reset closes the sibs
    ijtag_scan(1'b1, 1'b1, 1'b1, '0, '0, st, acc, dg);
    repeat (5) tms_seq(1'b1);
    tms_seq(1'b0);
    ir_scan(IR_IJTAG, cap);
    din = '0;
    dr_scan(din, 3, dout);
    check(dout[2:0] == 3'b000, "sibs closed by tms reset");
    open_s = 0;
    open_a = 0;
    open_d = 0;
    ijtag_scan(1'b1, 1'b1, 1'b1, '0, '0, st, acc, dg);
    trst_ni = 1'b0;
    #(tck_half / 3);
    trst_ni = 1'b1;
    tms_seq(1'b0);
    ir_scan(IR_IJTAG, cap);
    dr_scan(din, 3, dout);
    check(dout[2:0] == 3'b000, "sibs closed by trst");
    open_s = 0;
    open_a = 0;
    open_d = 0;
  endtask

  task automatic test_tap_access();
    logic [31:0] data;
    bit err;
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [9:0] last;
    int unsigned acks;
    tap_setup();
    tap_read(A_ID, data, err);
    check(!err && data == ID_VALUE, "tap read id");
    for (int k = 0; k < 3; k++) begin
      logic [31:0] value;
      value = $urandom;
      tap_write(A_CMP_MASK1, value, 1'b0);
      apb_expect(A_CMP_MASK1, value, "tap write seen on apb");
      apb_write(A_CMP_MASK0, ~value, 1'b0);
      tap_read(A_CMP_MASK0, data, err);
      check(!err && data == ~value, "apb write seen on tap");
    end
    clear_events();
    tap_write(A_STATUS, 32'h1, 1'b1);
    expect_reject("tap write to read-only raises cmd_reject");
    tap_read(12'h064, data, err);
    check(err && data == 0, "tap read of unmapped offset refused");
    clear_events();

    // a launch while busy is refused and sets acc_err
    acks = tap_acks;
    clk_run = 1'b0;
    tap_launch(1'b1, A_SKIP, 32'h55);
    tap_poll(st, acc);
    check(acc[0], "busy while the engine clock is stopped");
    tap_launch(1'b1, A_SKIP, 32'h66);
    clk_run = 1'b1;
    tap_wait(err, data, last);
    check(err, "launch while busy refused");
    check(tap_acks == acks + 1, "refused launch performs nothing");
    apb_expect(A_SKIP, 32'h55, "first launch performed");
    tap_write(A_SKIP, 32'h0, 1'b0);
    tap_status(st);
    check(st[1] && !st[0] && !st[2] && st[12], "status after access");
  endtask

  task automatic test_snapshots();
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [DIAG_W-1:0] dg;
    logic [DIAG_W-1:0] exp;
    tap_setup();
    t_mem_ready = 1'b1;
    apb_write(A_MASK, 32'h1, 1'b0);
    apb_write(A_ADDR_LO, 0, 1'b0);
    apb_write(A_ADDR_HI, 32'hFFF, 1'b0);
    run_len = 30;

    // run_done and run_fail always from one run
    for (int r = 0; r < 12; r++) begin
      bit fail;
      fail = 1'($urandom);
      clear_events();
      tck_wait(14);
      clk_wait(8);
      run_len = 100 + $urandom % 2000;
      run_fail_next = fail;
      apb_write(A_CTRL, 32'h1, 1'b0);
      for (int n = 0; n < 4; n++) begin
        tap_status(st);
        if (st[4]) check(st[5] == fail, "run_fail of the run in the snapshot");
        check(st[12], "snapshot valid");
      end
      wait_run_done();
      tck_wait(14);
      clk_wait(8);
      tap_status(st);
      check(st[4] && st[5] == fail && !st[3], "snapshot after run");
    end
    clear_events();
    t_post_busy = 1'b1;
    t_post_fail = 1'b1;
    t_capture.valid = 1'b1;
    t_run_stopped = 1'b1;
    tck_wait(14);
    clk_wait(8);
    tap_status(st);
    check(
        st[10] && st[9] && st[8] && st[7] == t_mem_ready && st[6] && st[5] == m_run_fail &&
          !st[4] && !st[3] && st[15:13] == 0 && !st[11],
        "status snapshot bits");
    t_post_busy   = 1'b0;
    t_post_fail   = 1'b0;
    t_run_stopped = 1'b0;

    // diagnostic snapshot: open, request, then shift it out
    for (int k = 0; k < 3; k++) begin
      t_capture = random_capture();
      t_run_fails = 16'($urandom);
      exp = {t_capture, t_run_fails};
      ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);
      ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);
      tck_wait(8);
      clk_wait(8);
      ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
      check(!st[11], "diag pending clears");
      check(dg == exp, "diag segment carries the capture");
    end
    ijtag_scan(1'b1, 1'b1, 1'b0, '0, '0, st, acc, dg);
  endtask

  function automatic int arcs_missing();
    int missing = 0;
    foreach (arc_seen[state, tms]) if (!arc_seen[state][tms]) missing++;
    return missing;
  endfunction

  // random tms walk until every arc of the state diagram has been taken
  task automatic test_tap_walk();
    int steps;
    bit tms;
    bit tdi;
    bit unused;
    tap_reset_tms();
    for (steps = 0; steps < 20000 && arcs_missing() != 0; steps++) begin
      tms = 1'($urandom);
      tdi = 1'($urandom);

      // an instruction shifted as 4'b0100 would select the sib network, whose
      // updates could launch accesses, so the bit that would complete it is set
      if (tap_ref == SHIFT_IR && ir_shift_ref[3:1] == 3'b100) tdi = 1'b1;
      tck_step(tms, tdi, unused);
    end
    check(arcs_missing() == 0, $sformatf("%0d tap arcs never taken", arcs_missing()));
    tap_reset_tms();
  endtask

  // scans held in Pause-IR and Pause-DR, then a bridge access through paused scans
  task automatic test_pause_scans();
    logic [31:0] value;
    logic [31:0] data;
    bit err;
    pause_scans = 1'b1;
    for (int k = 0; k < 3; k++) begin
      pause_cycles = 1 + k * 3;
      test_idcode_bypass();
    end
    pause_cycles = 5;
    tap_setup();
    for (int k = 0; k < 4; k++) begin
      value = 32'($urandom) & 32'hFFFF;
      tap_write(A_SKIP, value, 1'b0);
      apb_expect(A_SKIP, value, "tap write through paused scans");
      value = $urandom;
      apb_write(A_CMP_MASK0, value, 1'b0);
      tap_read(A_CMP_MASK0, data, err);
      check(!err && data == value, "tap read through paused scans");
    end
    pause_scans = 1'b0;
    tap_reset_tms();
  endtask

  // a diagnostic request outstanding when the engine is reset stays pending
  // and is answered with a snapshot taken after the reset
  task automatic test_diag_reset();
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [DIAG_W-1:0] dg;
    logic [DIAG_W-1:0] old_diag;
    logic [DIAG_W-1:0] new_diag;
    int polls;
    tap_setup();

    t_capture = random_capture();
    t_run_fails = 16'($urandom);
    old_diag = {t_capture, t_run_fails};
    ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);
    ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);
    tck_wait(8);
    clk_wait(8);
    ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
    check(dg == old_diag, "diag snapshot before the engine reset");
    tck_wait(8);
    clk_wait(8);

    t_capture = random_capture();
    t_run_fails = ~old_diag[15:0];
    new_diag = {t_capture, t_run_fails};

    // request with the engine clock stopped; the closing update is the request
    clk_run = 1'b0;
    tck_wait(2);
    ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);
    ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
    ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
    check(st[11], "diag pending while the engine clock stands");
    rst_ni = 1'b0;
    tck_wait(8);
    ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
    check(!st[1], "target ready low in reset");
    check(st[11], "diag request kept through the engine reset");

    clk_run = 1'b1;
    clk_wait(3);
    #(clk_half / 2);
    rst_ni = 1'b1;
    polls  = 0;
    do begin
      ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
      polls++;
    end while ((st[11] || !st[1]) && polls < 100);
    check(!st[11] && st[1], "diag request answered after the engine reset");
    ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);
    ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
    check(dg == new_diag, "diag snapshot taken after the engine reset");
    tck_wait(8);
    clk_wait(8);
    ijtag_scan(1'b1, 1'b1, 1'b0, '0, '0, st, acc, dg);
  endtask

  // Moves the clk_i grid so that a rising edge falls at the given time, by
  // stretching one low phase. The time must be at least three clk_i periods away.
  task automatic clk_align(input longint unsigned at);
    longint unsigned fall;
    longint unsigned period;
    longint unsigned low;
    @(posedge clk_i);
    period = 2 * clk_half;
    fall = $time + clk_half;
    low = clk_half + (at - fall - clk_half) % period;
    #1;
    clk_half = int'(low);
    @(negedge clk_i);
    #1;
    clk_half = int'(period / 2);
  endtask

  // the shortest readback: open diag, request, then capture after one
  // run-test/idle cycle, with the request's update-dr at swept clk_i phases
  longint unsigned diag_answer_max = 0;
  longint unsigned diag_phase;
  bit diag_watch = 1'b0;
  bit diag_align = 1'b0;
  bit diag_answered = 1'b0;

  // A process of its own follows the requesting update-dr, because a fork in
  // the readback task made the Verilator model take over an hour to compile.
  initial begin
    longint unsigned update_at;
    forever begin
      @(posedge u_access.update_dr iff diag_watch);
      diag_watch = 1'b0;
      update_at = $time + 2 * tck_half;
      if (diag_align) clk_align(update_at + diag_phase);
      @(posedge u_access.u_bridge.eng_diag_ack_q);
      if ($time - update_at > diag_answer_max) diag_answer_max = $time - update_at;
      diag_answered = 1'b1;
    end
  end

  task automatic test_diag_readback(input bit rated, input int sweep);
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [DIAG_W-1:0] dg;
    logic [DIAG_W-1:0] exp;
    int polls;
    longint unsigned phase;
    tap_setup();
    ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
    for (int k = 0; k < sweep + 3; k++) begin
      if (k < sweep) phase = longint'(k) * 2 * clk_half / sweep;
      else phase = (k == sweep) ? 1 : (k == sweep + 1) ? 2 * clk_half - 1 : clk_half;
      // the closing update of the last pass has requested the old word by now
      tck_wait(8);
      clk_wait(8);
      t_capture = random_capture();
      t_run_fails = 16'($urandom);
      exp = {t_capture, t_run_fails};

      // open diag; this update does not request
      ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);

      // the update-dr of the next scan requests
      diag_phase = phase;
      diag_align = rated;
      diag_answered = 1'b0;
      diag_watch = 1'b1;
      ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);

      // capture at once; its own update requests again and closes diag
      ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
      wait (diag_answered);
      if (rated) begin
        check(!st[11], $sformatf("diag pending clear at the next capture, phase %0d ps", phase));
        check(dg == exp, $sformatf("next capture carries the requested snapshot, phase %0d ps",
                                   phase));
      end else if (!st[11]) begin
        check(dg == exp, "diag pending clear only with the requested snapshot");
      end else begin
        polls = 0;
        do begin
          ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
          polls++;
        end while (st[11] && polls < 100);
        check(!st[11], "diag pending clears");
        ijtag_scan(1'b1, 1'b0, 1'b1, '0, '0, st, acc, dg);
        ijtag_scan(1'b1, 1'b0, 1'b0, '0, '0, st, acc, dg);
        check(dg == exp, "diag snapshot after the pending one");
      end
    end
    tck_wait(8);
    clk_wait(8);
    ijtag_scan(1'b1, 1'b1, 1'b0, '0, '0, st, acc, dg);
  endtask

  // trst at many points after the update-dr of a write
  task automatic test_trst_sweep(input int points);
    logic [31:0] old_value;
    logic [31:0] after;
    logic [31:0] value;
    logic [31:0] data;
    bit err;
    int unsigned acks;
    int step;
    step = (tck_half * 2) / 7 + clk_half / 3 + 1;
    for (int k = 0; k < points; k++) begin
      tap_setup();
      apb_read(A_SKIP, old_value, err);
      value = (old_value + 32'h1 + 32'($urandom % 100)) & 32'hFFFF;
      acks  = tap_acks;
      tap_launch(1'b1, A_SKIP, value);
      #(1 + k * step);
      trst_ni = 1'b0;
      #(1 + $urandom % (2 * tck_half));
      trst_ni = 1'b1;
      tck_wait(12);
      clk_wait(40);
      apb_read(A_SKIP, after, err);
      check(after == old_value || after == value, "trst leaves the old or the written value");
      check(tap_acks - acks == ((after == value) ? 1 : 0), "trst performs the write at most once");
      tap_setup();
      acks = tap_acks;
      tap_read(A_SKIP, data, err);
      check(!err && data == after, "first access after trst");
      check(tap_acks == acks + 1, "first access after trst performed once");
    end
  endtask

  // engine reset while an access is in flight
  task automatic test_rst_sweep(input int points);
    logic [STATUS_W-1:0] st;
    logic [43:0] acc;
    logic [31:0] data;
    bit err;
    int polls;
    int step;
    int width;
    step = (tck_half * 2) / 5 + clk_half / 3 + 1;
    for (int k = 0; k < points; k++) begin
      tap_setup();
      tap_launch(1'b0, A_ID, 0);
      #(1 + k * step);
      rst_ni = 1'b0;
      case (k % 3)
        0: width = 1;
        1: width = 5;
        default: width = 3 * (2 * tck_half) / (2 * clk_half) + 2;
      endcase
      clk_wait(width);
      #(clk_half / 2);
      rst_ni = 1'b1;
      polls  = 0;
      do begin
        tap_poll(st, acc);
        polls++;
      end while ((st[0] || !st[1]) && polls < 100);
      check(!st[0] && st[1], "busy clears and target ready returns");
      if (k * step < 2 * tck_half) check(acc[1], "early engine reset aborts the access");
      if (!acc[1]) check(acc[43:12] == ID_VALUE, "access completed old_value the reset");
      tap_read(A_ID, data, err);
      check(!err && data == ID_VALUE, "access after engine reset");
    end

    // no launch while target-ready is low
    tap_setup();
    rst_ni = 1'b0;
    for (int n = 0; n < 4; n++) begin
      @(posedge tck_i);
      if (!u_access.u_bridge.target_ready_o) break;
      check(n < 3, "target ready falls within three tck cycles");
    end
    tap_poll(st, acc);
    check(!st[1], "target ready low in reset");
    tap_launch(1'b1, A_SKIP, 32'h99);
    tap_poll(st, acc);
    check(!acc[0] && acc[1], "launch in reset refused");
    #(clk_half / 2);
    rst_ni = 1'b1;
    polls  = 0;
    do begin
      tap_poll(st, acc);
      polls++;
    end while (!st[1] && polls < 100);
    tap_write(A_SKIP, 32'h1234, 1'b0);
    apb_expect(A_SKIP, 32'h1234, "first launch after target ready");
  endtask

  task automatic note(input string what);
    $display("[%0t ps] tb_access: %s", $time, what);
  endtask

  task automatic tap_suite();
    test_tap_access();
    test_snapshots();
    test_diag_reset();
  endtask

  task automatic set_ratio(input int unsigned tck_ps, input int unsigned clk_ps);
    tck_half = tck_ps / 2;
    clk_half = clk_ps / 2;
    tck_wait(2);
    clk_wait(2);
  endtask

  initial begin
    rst_ni = 1'b0;
    trst_ni = 1'b0;
    tms_i = 1'b1;
    tdi_i = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    drv_req = '0;
    use_drv = 1'b0;
    post_budget = 4'd5;
    #(5 * tck_half + 3 * clk_half + 17);
    trst_ni = 1'b1;
    engine_reset(4);

    note("test_reset_values()");
    test_reset_values();
    note("test_budget_strap()");
    test_budget_strap();
    note("test_rw_registers()");
    test_rw_registers();
    note("test_refusals()");
    test_refusals();
    note("test_prog()");
    test_prog();
    note("test_hw_reads()");
    test_hw_reads();
    note("test_events()");
    test_events();
    note("test_repair_writes()");
    test_repair_writes();
    note("test_tt_ana()");
    test_tt_ana();
    note("test_start_rules()");
    test_start_rules();
    note("test_concurrent()");
    test_concurrent();
    note("test_first_cycle_apb()");
    test_first_cycle_apb();
    note("test_idcode_bypass()");
    test_idcode_bypass();
    note("test_sib()");
    test_sib();
    note("test_tap_walk()");
    test_tap_walk();
    note("test_pause_scans()");
    test_pause_scans();

    // 50 MHz tck, 480 MHz clk
    note("tap_suite()");
    tap_suite();
    note("test_diag_readback(1, 32)");
    test_diag_readback(1'b1, 32);
    note($sformatf("diag answer at most %0d ps after the requesting update-dr", diag_answer_max));
    note("test_trst_sweep(24)");
    test_trst_sweep(24);
    note("test_rst_sweep(12)");
    test_rst_sweep(12);

    // slow tck
    note("set_ratio(100000, 2083)");
    set_ratio(100000, 2083);
    note("tap_suite()");
    tap_suite();
    note("test_diag_readback(1, 8)");
    test_diag_readback(1'b1, 8);
    note("test_trst_sweep(6)");
    test_trst_sweep(6);

    // clk slower than tck
    note("set_ratio(20000, 41000)");
    set_ratio(20000, 41000);
    note("tap_suite()");
    tap_suite();
    note("test_diag_readback(0, 4)");
    test_diag_readback(1'b0, 4);
    note("test_trst_sweep(16)");
    test_trst_sweep(16);
    note("test_rst_sweep(9)");
    test_rst_sweep(9);

    // near ratios
    note("set_ratio(20000, 17000)");
    set_ratio(20000, 17000);
    note("tap_suite()");
    tap_suite();
    note("test_diag_readback(0, 4)");
    test_diag_readback(1'b0, 4);
    note("test_trst_sweep(8)");
    test_trst_sweep(8);
    note("test_rst_sweep(6)");
    test_rst_sweep(6);

    $display("tb_access: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_access failed");
    $finish;
  end

  initial begin
    #(64'd100_000_000_000);
    $fatal(1, "tb_access: timeout");
  end

endmodule
