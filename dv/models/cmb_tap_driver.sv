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

  // the delays below are set at run time and are never zero
  // verilator lint_off ZERODLY

  // TCK runs freely from time zero. TRST is held low for the first two TCK
  // periods, so the chain starts in Test-Logic-Reset without a call.
  initial begin
    tck_o = 1'b0;
    forever begin
      #(half_period_ps);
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

  // from Run-Test/Idle to Shift-IR or Shift-DR, and from Exit1 back
  task automatic enter_ir();
    step(1'b1);
    step(1'b1);
    step(1'b0);
    step(1'b0);
  endtask

  task automatic enter_dr();
    step(1'b1);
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
