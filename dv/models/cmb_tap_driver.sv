module cmb_tap_driver #(
    parameter int unsigned HALF_PERIOD_PS = 10000
) (
    output logic tck_o,
    output logic trst_no,
    output logic tms_o,
    output logic tdi_o,
    input  logic tdo_i
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned MAX_SCAN = 1024;

  int unsigned half_period_ps = HALF_PERIOD_PS;
  int unsigned pause_ps = 0;

  // TAP state as TMS steers it, kept to time the stays in Run-Test/Idle
  typedef enum int {
    TLR,
    RTI,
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

  tap_state_e state = TLR;
  int unsigned stay = 0;
  bit stay_since_gap = 1'b0;
  int unsigned exact_gap = 0;
  int unsigned gap_overruns = 0;
  int unsigned gap_misses = 0;
  bit gap_exit = 1'b0;
  int unsigned gaps_taken = 0;

  // the delays below are set at run time and are never zero
  // verilator lint_off ZERODLY

  // TCK runs freely from time zero. TRST is held low for the first two TCK
  // periods, so the chain starts in Test-Logic-Reset without a call.
  initial begin
    tck_o = 1'b0;
    forever begin
      #(half_period_ps);
      if (pause_ps != 0) begin
        #(pause_ps);
        pause_ps = 0;
      end
      tck_o = !tck_o;
    end
  end

  initial begin
    trst_no = 1'b0;
    tms_o   = 1'b0;
    tdi_o   = 1'b0;
    #(4 * half_period_ps + half_period_ps / 2);
    trst_no = 1'b1;
  end

  function automatic void set_half_period(int ps);
    if (ps < 1) $error("%m: half period %0d ps is not valid", ps);
    else half_period_ps = ps;
  endfunction

  // Hold TCK low for ps more before its next rising edge. Call it while no scan
  // is under way and TCK is low.
  function automatic void delay_rise(int ps);
    if (ps < 1) $error("%m: delay %0d ps is not valid", ps);
    else pause_ps = ps;
  endfunction

  // With a gap set, every scan leaves Run-Test/Idle after exactly that many TCK
  // cycles there, counted from the end of the previous scan or TAP reset. A stay
  // that began before the call is left alone. 0 lets the TAP idle for as long as
  // the caller takes between scans.
  function automatic void set_gap(int unsigned cycles);
    exact_gap = cycles;
    stay_since_gap = 1'b0;
    gap_overruns = 0;
    gap_misses = 0;
    gaps_taken = 0;
  endfunction

  function automatic tap_state_e next_state(tap_state_e from, bit tms);
    case (from)
      TLR: return tms ? TLR : RTI;
      RTI: return tms ? SELECT_DR : RTI;
      SELECT_DR: return tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR, SHIFT_DR: return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms ? UPDATE_DR : SHIFT_DR;
      SELECT_IR: return tms ? TLR : CAPTURE_IR;
      CAPTURE_IR, SHIFT_IR: return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms ? UPDATE_IR : SHIFT_IR;
      default: return tms ? SELECT_DR : RTI;
    endcase
  endfunction

  always @(posedge tck_o or negedge trst_no) begin
    if (trst_no !== 1'b1) begin
      state = TLR;
      stay  = 0;
    end else begin
      if (state == RTI) begin
        stay++;
        if (tms_o && gap_exit && stay != exact_gap) gap_misses++;
        if (tms_o) gap_exit = 1'b0;
      end else begin
        stay = 0;
        stay_since_gap = 1'b1;
      end
      state = next_state(state, tms_o);
    end
  end

  // TMS and TDI change on the falling edge, TDO is taken at the rising edge
  task automatic clock(input bit tms, input bit tdi, output logic tdo);
    @(negedge tck_o);
    tms_o = tms;
    tdi_o = tdi;
    @(posedge tck_o);
    tdo = tdo_i;
  endtask

  task automatic step(input bit tms);
    @(negedge tck_o);
    tms_o = tms;
    tdi_o = 1'b0;
    @(posedge tck_o);
  endtask

  task automatic idle(int n);
    repeat (n) step(1'b0);
  endtask

  task automatic reset_trst();
    @(negedge tck_o);
    trst_no = 1'b0;
    tms_o   = 1'b0;
    repeat (2) @(negedge tck_o);
    trst_no = 1'b1;
    step(1'b0);
  endtask

  task automatic reset_tms();
    repeat (5) step(1'b1);
    step(1'b0);
  endtask

  // A TRST pulse at any point, also in the middle of a scan. The TAP is then
  // out of step with the running task: follow it with reset_tms().
  task automatic pulse_trst(int delay_ps, int width_ps);
    fork
      begin
        #(delay_ps);
        trst_no = 1'b0;
        #(width_ps);
        trst_no = 1'b1;
      end
    join_none
  endtask

  // from Run-Test/Idle to Select-DR-Scan, after the exact gap when one is set
  task automatic leave_idle();
    @(negedge tck_o);
    if (exact_gap != 0 && state == RTI && stay_since_gap) begin
      if (stay >= exact_gap) begin
        gap_overruns++;
        $error("%m: %0d TCK cycles in Run-Test/Idle already, the gap is %0d", stay, exact_gap);
      end
      while (stay + 1 < exact_gap) begin
        tms_o = 1'b0;
        tdi_o = 1'b0;
        @(posedge tck_o);
        @(negedge tck_o);
      end
      gaps_taken++;
      gap_exit = 1'b1;
    end
    tms_o = 1'b1;
    tdi_o = 1'b0;
    @(posedge tck_o);
  endtask

  // from Run-Test/Idle to Shift-IR or Shift-DR, and from Exit1 back
  task automatic enter_ir();
    leave_idle();
    step(1'b1);
    step(1'b0);
    step(1'b0);
  endtask

  task automatic enter_dr();
    leave_idle();
    step(1'b0);
    step(1'b0);
  endtask

  task automatic leave();
    step(1'b1);
    step(1'b0);
  endtask

  // din[0] is shifted first and dout[0] is the first bit out of TDO
  task automatic scan_ir_wide(input int len, input logic [MAX_SCAN-1:0] din,
                              output logic [MAX_SCAN-1:0] dout);
    dout = '0;
    if (len < 1 || len > MAX_SCAN) begin
      $error("%m: instruction scan of %0d bits", len);
      return;
    end
    enter_ir();
    for (int i = 0; i < len; i++) clock(i == len - 1, din[i], dout[i]);
    leave();
  endtask

  task automatic scan_dr_wide(input int len, input logic [MAX_SCAN-1:0] din,
                              output logic [MAX_SCAN-1:0] dout);
    dout = '0;
    if (len < 1 || len > MAX_SCAN) begin
      $error("%m: data scan of %0d bits", len);
      return;
    end
    enter_dr();
    for (int i = 0; i < len; i++) clock(i == len - 1, din[i], dout[i]);
    leave();
  endtask

  task automatic scan_ir(input logic [3:0] ir, output logic [3:0] captured);
    enter_ir();
    for (int i = 0; i < 4; i++) clock(i == 3, ir[i], captured[i]);
    leave();
  endtask

  task automatic scan_dr(input int len, input logic [255:0] din, output logic [255:0] dout);
    dout = '0;
    if (len < 1 || len > 256) begin
      $error("%m: data scan of %0d bits, longer ones take scan_dr_wide", len);
      return;
    end
    enter_dr();
    for (int i = 0; i < len; i++) clock(i == len - 1, din[i], dout[i]);
    leave();
  endtask

  // verilator lint_on ZERODLY

endmodule
