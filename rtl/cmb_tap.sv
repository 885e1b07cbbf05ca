module cmb_tap #(
    parameter cmb_pkg::cmb_cfg_t CFG = cmb_pkg::CMB_CFG_DEFAULT,
    parameter logic [31:0] IDCODE = CFG.idcode,
    parameter logic [3:0] IJTAG_IR = 4'b0100
) (
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_oe_o,
    // sib network
    output logic ijtag_sel_o,
    output logic tlr_o,
    output logic capture_dr_o,
    output logic shift_dr_o,
    output logic update_dr_o,
    input  logic ijtag_tdo_i,
    // host state for a link network
    output logic rti_o,
    output logic tlr_reg_o
);

  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'b0001;
  localparam logic [IR_W-1:0] IR_IJTAG = IJTAG_IR;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0101;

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

  tap_state_e state_q;
  tap_state_e state_d;

  // controller
  always_comb begin
    unique case (state_q)
      TEST_LOGIC_RESET: state_d = tms_i ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        state_d = tms_i ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_d = tms_i ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_d = tms_i ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_d = tms_i ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        state_d = tms_i ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_d = tms_i ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_d = tms_i ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_d = tms_i ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      default:          state_d = TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) state_q <= TEST_LOGIC_RESET;
    else state_q <= state_d;
  end

  // test-logic-reset from a flop of its own, so that it can drive resets without a glitch
  logic tlr_reg_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) tlr_reg_q <= 1'b1;
    else tlr_reg_q <= (state_d == TEST_LOGIC_RESET);
  end

  // instruction register
  logic [IR_W-1:0] ir_shift_q;
  logic [IR_W-1:0] ir_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      ir_shift_q <= '0;
      ir_q <= IR_IDCODE;
    end else begin
      unique case (state_q)
        TEST_LOGIC_RESET: ir_q <= IR_IDCODE;
        CAPTURE_IR: ir_shift_q <= IR_CAPTURE;
        SHIFT_IR: ir_shift_q <= {tdi_i, ir_shift_q[IR_W-1:1]};
        UPDATE_IR: ir_q <= ir_shift_q;
        default: ;
      endcase
    end
  end

  logic sel_idcode;
  logic sel_ijtag;

  assign sel_idcode = (ir_q == IR_IDCODE);
  assign sel_ijtag  = (ir_q == IR_IJTAG);

  // idcode and bypass
  logic [31:0] idcode_q;
  logic        bypass_q;

  always_ff @(posedge tck_i) begin
    if (state_q == CAPTURE_DR) begin
      idcode_q <= IDCODE;
      bypass_q <= 1'b0;
    end else if (state_q == SHIFT_DR) begin
      idcode_q <= {tdi_i, idcode_q[31:1]};
      bypass_q <= tdi_i;
    end
  end

  // tdo on the falling edge
  logic dr_out;
  logic tdo_q;
  logic tdo_oe_q;

  always_comb begin
    if (sel_idcode) dr_out = idcode_q[0];
    else if (sel_ijtag) dr_out = ijtag_tdo_i;
    else dr_out = bypass_q;
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else begin
      // Held low outside the shift states, where it is not read, so that it leaves
      // the reset known although the idcode and bypass registers have no reset.
      if (state_q == SHIFT_IR) tdo_q <= ir_shift_q[0];
      else if (state_q == SHIFT_DR) tdo_q <= dr_out;
      else tdo_q <= 1'b0;
      tdo_oe_q <= (state_q == SHIFT_IR) || (state_q == SHIFT_DR);
    end
  end

  assign tdo_o = tdo_q;
  assign tdo_oe_o = tdo_oe_q;

  assign ijtag_sel_o = sel_ijtag;
  assign tlr_o = (state_q == TEST_LOGIC_RESET);
  assign capture_dr_o = (state_q == CAPTURE_DR);
  assign shift_dr_o = (state_q == SHIFT_DR);
  assign update_dr_o = (state_q == UPDATE_DR);
  assign rti_o = (state_q == RUN_TEST_IDLE);
  assign tlr_reg_o = tlr_reg_q;

`ifndef SYNTHESIS
  // disable iff reads the reset as a synchronous input
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge tck_i) disable iff (!trst_ni)
                   state_q == TEST_LOGIC_RESET |=> ir_q == IR_IDCODE);
  assert property (@(posedge tck_i) disable iff (!trst_ni)
                   tms_i [* 5] |=> state_q == TEST_LOGIC_RESET);
  assert property (@(posedge tck_i) disable iff (!trst_ni)
                   tdo_oe_q |-> state_q == SHIFT_IR || state_q == SHIFT_DR);
  // both take state_d at every edge, so they agree from the first edge on
  assert property (@(posedge tck_i) disable iff (!trst_ni)
                   1'b1 |=> tlr_reg_q == (state_q == TEST_LOGIC_RESET));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
